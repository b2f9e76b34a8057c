// Start port in place of svr_ctx: fenced starts, answered late on request.
module svr_acq_ctx_stub
  import svr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the sample counter is enough here
    input svr_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic           start_valid_i,
    output logic           start_ready_o,
    input  svr_start_req_t start_i,
    output logic           start_rsp_valid_o,
    output svr_start_rsp_t start_rsp_o
);

  int late_left;

  initial late_left = 0;

  logic                         busy;
  int                           delay;
  /* verilator lint_off UNUSEDSIGNAL */  // only the start sample decides the answer
  svr_start_req_t               held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   GenW-1:0] gen;
  logic           [SampleW-1:0] limit;

  logic                         roll;

  always @(posedge clk) roll <= $urandom_range(3) != 0;

  assign start_ready_o = rst_n && !busy && roll;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy              <= 1'b0;
      delay             <= 0;
      held              <= '0;
      gen               <= '0;
      limit             <= '0;
      start_rsp_valid_o <= 1'b0;
      start_rsp_o       <= '0;
    end else begin
      start_rsp_valid_o <= 1'b0;
      if (start_valid_i && start_ready_o) begin
        busy  <= 1'b1;
        held  <= start_i;
        limit <= time_i.sample + SampleW'(StartLead);
        delay <= 3 + $urandom_range(6);
      end else if (busy) begin
        delay <= delay - 1;
        if (delay == 0) begin
          busy                 <= 1'b0;
          start_rsp_valid_o    <= 1'b1;
          start_rsp_o.now      <= time_i.sample;
          start_rsp_o.accepted <= late_left == 0 && held.start_sample >= limit;
          if (late_left == 0 && held.start_sample >= limit) begin
            gen             <= gen + 1'b1;
            start_rsp_o.gen <= gen + 1'b1;
          end else begin
            start_rsp_o.gen <= gen;
            if (late_left > 0) begin
              late_left <= late_left - 1;
            end
          end
        end
      end
    end
  end

endmodule
