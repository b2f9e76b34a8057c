// Signed multiplier in two pipeline stages, split on the halves of the second operand.
module svr_loop_mul #(
    parameter  int unsigned AW = 19,
    parameter  int unsigned BW = 19,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;

  logic signed [AW+LowW:0]    low_q;  // a times the low half, taken as unsigned
  logic signed [AW+HighW-1:0] high_q;

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    low_q  <= a_i * $signed({1'b0, b_i[LowW-1:0]});
    high_q <= a_i * $signed(b_i[BW-1:LowW]);
  end

  // SUM
  always_ff @(posedge clk) begin
    p_o <= (PW'(high_q) <<< LowW) + PW'(low_q);
  end

endmodule
