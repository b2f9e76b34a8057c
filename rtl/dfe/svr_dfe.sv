// Sample front end of every band with its register port.
module svr_dfe
  import svr_pkg::*;
#(
    parameter svr_cfg_t Cfg       = SvrCfgDefault,
    parameter type      smp_t     = svr_smp_t,
    parameter type      time_t    = svr_time_t,
    parameter type      reg_req_t = svr_reg_req_t,
    parameter type      reg_rsp_t = svr_reg_rsp_t
) (
    input logic  clk,
    input logic  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot is needed here
    input time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PORTS
    input  logic [Cfg.Bands-1:0]           smp_valid_i,
    input  logic [Cfg.Bands-1:0][RawW-1:0] smp_i_i,
    input  logic [Cfg.Bands-1:0][RawW-1:0] smp_q_i,
    output logic [Cfg.Bands-1:0][AgcW-1:0] agc_gain_o,

    // REGISTERS
    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o,

    // SAMPLES
    output smp_t                 smp_o [Cfg.Bands],
    output logic [Cfg.Bands-1:0] slip_o
);

  import svr_dfe_pkg::RegOffsetW;

  localparam int unsigned Bands = Cfg.Bands;
  localparam int unsigned BandIndexW = 4;
  localparam logic [7:0] WindowPage = 8'h02;  // address bits 19:12

  // REQUEST DECODE
  // Requests are taken only in the last slot, so a write applies from a
  // period boundary and never meets a counter event in the same clock.
  logic                                    rsp_valid_q;
  reg_rsp_t                                rsp_q;
  logic                                    slot_last;
  logic                                    accept;
  logic     [BandIndexW-1:0]               band_index;
  logic                                    in_window;
  logic                                    band_known;
  logic     [RegOffsetW-1:0]               offset;

  logic     [     Bands-1:0]               band_access;
  logic     [     Bands-1:0][RegDataW-1:0] band_rdata;
  logic     [     Bands-1:0]               band_error;

  assign slot_last       = time_i.slot == SlotW'(SlotsPerSample - 1);
  assign reg_req_ready_o = slot_last && !rsp_valid_q;
  assign accept          = reg_req_valid_i && reg_req_ready_o;
  assign in_window       = reg_req_i.addr[RegAddrW-1:12] == WindowPage;
  assign band_index      = reg_req_i.addr[11:8];
  assign band_known      = in_window && 32'(band_index) < Bands;
  assign offset          = reg_req_i.addr[RegOffsetW-1:0];

  for (genvar band = 0; band < Bands; band++) begin : g_access
    assign band_access[band] = accept && band_known && 32'(band_index) == band;
  end

  // RESPONSE
  logic [RegDataW-1:0] selected_rdata;
  logic                selected_error;

  always_comb begin
    selected_rdata = '0;
    selected_error = 1'b1;
    for (int band = 0; band < Bands; band++) begin
      if (band_known && 32'(band_index) == band) begin
        selected_rdata = band_rdata[band];
        selected_error = band_error[band];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else if (accept) begin
      rsp_valid_q <= 1'b1;
      rsp_q.rdata <= selected_rdata;
      rsp_q.error <= selected_error;
    end else if (reg_rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;

  // BANDS
  for (genvar band = 0; band < Bands; band++) begin : g_band
    svr_dfe_band #(
        .smp_t(smp_t)
    ) u_band (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot_i      (time_i.slot),
        .smp_valid_i (smp_valid_i[band]),
        .smp_i_i     (smp_i_i[band]),
        .smp_q_i     (smp_q_i[band]),
        .agc_gain_o  (agc_gain_o[band]),
        .smp_o       (smp_o[band]),
        .slip_o      (slip_o[band]),
        .reg_access_i(band_access[band]),
        .reg_write_i (reg_req_i.write),
        .reg_offset_i(offset),
        .reg_wdata_i (reg_req_i.wdata),
        .reg_strb_i  (reg_req_i.strb),
        .reg_rdata_o (band_rdata[band]),
        .reg_error_o (band_error[band])
    );
  end

  // PARAMETER CHECKS
  if (Bands < 1 || Bands > MaxBands) begin : g_bad_bands
    $error("svr_dfe supports one or two bands");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid_o && !reg_rsp_ready_i |=> reg_rsp_valid_o && $stable(
      reg_rsp_o
  ))
  else $error("register response dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid_o |-> !reg_req_ready_o)
  else $error("register request taken while a response is pending");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> $onehot0(band_access))
  else $error("register request routed to more than one band");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
