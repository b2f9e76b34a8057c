// Pipelined restoring divider for the normalized DLL discriminator, one quotient bit a clock.
module svr_loop_div
  import svr_loop_pkg::*;
#(
    parameter int unsigned NumW = 38,  // signed numerator
    parameter int unsigned DenW = 37,  // unsigned denominator
    localparam int unsigned RemW = DenW + 3
) (
    input  logic                   clk,
    input  logic signed [NumW-1:0] num_i,
    input  logic        [DenW-1:0] den_i,
    output logic signed [ErrW-1:0] quot_o  // num / den in units of 2^-12, saturated
);

  // The magnitude of the numerator is below eight denominators once the
  // saturating cases are set aside, so every step compares the remainder with
  // four denominators and doubles it.
  localparam logic [DivBits-1:0] QuotMax = '1;

  logic [   RemW-1:0] rem_q [DivBits+1];
  logic [   RemW-1:0] four_q[DivBits+1];
  logic [DivBits-1:0] quot_q[DivBits+1];
  logic               neg_q [DivBits+1];
  logic               clip_q[DivBits+1];  // quotient at or above 8
  logic               zero_q[DivBits+1];  // denominator zero

  // ENTRY
  always_ff @(posedge clk) begin
    logic [NumW-1:0] magnitude;
    magnitude = num_i[NumW-1] ? -num_i : num_i;
    rem_q[0]  <= RemW'(magnitude);
    four_q[0] <= RemW'(den_i) << 2;
    quot_q[0] <= '0;
    neg_q[0]  <= num_i[NumW-1];
    clip_q[0] <= (RemW + 1)'(magnitude) >= ((RemW + 1)'(den_i) << 3);
    zero_q[0] <= den_i == '0;
  end

  // STEPS
  for (genvar step = 0; step < DivBits; step++) begin : g_step
    logic            take;
    logic [RemW-1:0] rest;

    logic [  RemW:0] diff;

    assign diff = {1'b0, rem_q[step]} - {1'b0, four_q[step]};
    assign take = !diff[RemW];
    assign rest = take ? diff[RemW-1:0] : rem_q[step];

    always_ff @(posedge clk) begin
      rem_q[step+1]  <= rest << 1;
      four_q[step+1] <= four_q[step];
      quot_q[step+1] <= {quot_q[step][DivBits-2:0], take};
      neg_q[step+1]  <= neg_q[step];
      clip_q[step+1] <= clip_q[step];
      zero_q[step+1] <= zero_q[step];
    end
  end

  // SIGN
  always_ff @(posedge clk) begin
    logic [DivBits-1:0] magnitude;
    magnitude = zero_q[DivBits] ? '0 : clip_q[DivBits] ? QuotMax : quot_q[DivBits];
    quot_o <= neg_q[DivBits] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the last remainder and divisor copies are not needed
  logic [RemW-1:0] unused_rem;
  logic [RemW-1:0] unused_four;
  assign unused_rem  = rem_q[DivBits];
  assign unused_four = four_q[DivBits];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
