// Sequential restoring divider, one quotient bit per clock.
module svr_acq_divide #(
    parameter int unsigned DW = 32,  // dividend
    parameter int unsigned VW = 16   // divisor
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          start_i,
    input  logic [DW-1:0] dividend_i,
    input  logic [VW-1:0] divisor_i,
    output logic          busy_o,
    output logic          done_o,
    output logic [DW-1:0] quotient_o,
    output logic [VW-1:0] remainder_o
);

  localparam int unsigned CountW = $clog2(DW + 1);

  logic [CountW-1:0] count_q;
  logic [    VW-1:0] divisor_q;
  logic [    DW-1:0] quotient_q;
  logic [      VW:0] partial_q;
  logic              busy_q;
  logic              done_q;
  logic [      VW:0] shifted;
  logic [      VW:0] trial;
  logic              fits;

  // STEP
  // The partial remainder stays below the divisor, so one extra bit holds
  // the shifted value.
  assign shifted = {partial_q[VW-1:0], quotient_q[DW-1]};
  assign trial   = shifted - {1'b0, divisor_q};
  assign fits    = shifted >= {1'b0, divisor_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      divisor_q  <= '0;
      quotient_q <= '0;
      partial_q  <= '0;
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        count_q    <= CountW'(DW);
        divisor_q  <= divisor_i;
        quotient_q <= dividend_i;
        partial_q  <= '0;
        busy_q     <= 1'b1;
      end else if (busy_q) begin
        partial_q  <= fits ? trial : shifted;
        quotient_q <= {quotient_q[DW-2:0], fits};
        count_q    <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = partial_q[VW-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) start_i && !busy_q |-> divisor_i != '0)
  else $error("division by zero");
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> partial_q < {1'b0, divisor_q})
  else $error("partial remainder reached the divisor");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
