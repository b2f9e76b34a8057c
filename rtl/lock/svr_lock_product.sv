// Product of a ratio and a power in three clocks, on two shared multipliers.
module svr_lock_product
  import svr_lock_pkg::*;
(
    input  logic                clk,
    input  logic [  RatioW-1:0] ratio_i  [2],  // registered, a copy for each half
    input  logic [    PowW-1:0] value_i,       // registered
    output logic [ProductW-1:0] product_o      // three clocks after the operands
);

  localparam int unsigned HalfW = PowW / 2;
  localparam int unsigned PartW = RatioW + HalfW;

  logic [PartW-1:0] low;
  logic [PartW-1:0] high;

  // HALVES
  svr_mul #(
      .AW    (RatioW),
      .BW    (HalfW),
      .Signed(1'b0),
      .Slices(2)
  ) u_low (
      .clk(clk),
      .a_i(ratio_i[0]),
      .b_i(value_i[HalfW-1:0]),
      .p_o(low)
  );

  svr_mul #(
      .AW    (RatioW),
      .BW    (PowW - HalfW),
      .Signed(1'b0),
      .Slices(2)
  ) u_high (
      .clk(clk),
      .a_i(ratio_i[1]),
      .b_i(value_i[PowW-1:HalfW]),
      .p_o(high)
  );

  // JOIN
  // The halves overlap in the ratio's width only, so the join is a short add.
  always_ff @(posedge clk) begin
    product_o <= {high + PartW'(low[PartW-1:HalfW]), low[HalfW-1:0]};
  end

  // PARAMETER CHECKS
  if (ProductW != PartW + HalfW || PowW != 2 * HalfW) begin : g_bad_width
    $error("svr_lock_product needs an even power width");
  end

endmodule
