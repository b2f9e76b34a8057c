// Unsigned multiplier in two pipeline stages.
module svr_lock_mult #(
    parameter  int unsigned AW = 26,
    parameter  int unsigned BW = 26,
    localparam int unsigned PW = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a_i,
    input  logic [BW-1:0] b_i,
    output logic [PW-1:0] p_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;

  logic [ AW+LowW-1:0] low_q;
  logic [AW+HighW-1:0] high_q;
  logic [      PW-1:0] product_q;

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    low_q  <= a_i * b_i[LowW-1:0];
    high_q <= a_i * b_i[BW-1:LowW];
  end

  // SUM
  always_ff @(posedge clk) begin
    product_q <= PW'(low_q) + (PW'(high_q) << LowW);
  end

  assign p_o = product_q;

endmodule
