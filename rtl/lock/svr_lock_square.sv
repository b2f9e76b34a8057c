// Square of an arm magnitude in three clocks, from three products of its halves.
module svr_lock_square
  import svr_lock_pkg::*;
(
    input  logic            clk,
    input  logic [MagW-1:0] mag_i,    // registered
    output logic [PowW-1:0] square_o  // three clocks after the operand
);

  localparam int unsigned HalfW = MagW / 2;

  logic [2*HalfW-1:0] high;  // h h
  logic [2*HalfW-1:0] middle;  // h l
  logic [2*HalfW-1:0] low;  // l l

  // PRODUCTS OF THE HALVES
  // Three slices keep each first-stage product at 13 x 5 bits, because the
  // 13 x 7 products of two slices missed the clock after repair.
  svr_mul #(
      .AW    (HalfW),
      .BW    (HalfW),
      .Signed(1'b0),
      .Slices(3)
  ) u_high (
      .clk(clk),
      .a_i(mag_i[MagW-1:HalfW]),
      .b_i(mag_i[MagW-1:HalfW]),
      .p_o(high)
  );

  svr_mul #(
      .AW    (HalfW),
      .BW    (HalfW),
      .Signed(1'b0),
      .Slices(3)
  ) u_middle (
      .clk(clk),
      .a_i(mag_i[MagW-1:HalfW]),
      .b_i(mag_i[HalfW-1:0]),
      .p_o(middle)
  );

  svr_mul #(
      .AW    (HalfW),
      .BW    (HalfW),
      .Signed(1'b0),
      .Slices(3)
  ) u_low (
      .clk(clk),
      .a_i(mag_i[HalfW-1:0]),
      .b_i(mag_i[HalfW-1:0]),
      .p_o(low)
  );

  // SUM
  // h h and l l do not overlap, so the square is one addition of 2 h l. The
  // square fits the power word, so the carry out is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DiffW-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square = add_wide({1'b0, high, low}, DiffW'({middle, 1'b0}) << HalfW, 1'b0);

  always_ff @(posedge clk) begin
    square_o <= square[PowW-1:0];
  end

  // PARAMETER CHECKS
  if (MagW != 2 * HalfW || PowW != 2 * MagW) begin : g_bad_width
    $error("svr_lock_square needs an even magnitude width");
  end

endmodule
