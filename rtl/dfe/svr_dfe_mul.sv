// Two-stage complex multiplier of one band, shared by its notches and its requantizer.
module svr_dfe_mul
  import svr_dfe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic signed [OperandAW-1:0] a_re_i,
    input logic signed [OperandAW-1:0] a_im_i,
    input logic signed [OperandBW-1:0] b_re_i,
    input logic signed [OperandBW-1:0] b_im_i,
    input logic signed [    BiasW-1:0] bias_re_i,  // added to the real product
    input logic signed [    BiasW-1:0] bias_im_i,
    input logic        [    PoleW-1:0] pole_i,

    output logic signed [ProdW-1:0] prod_re_o,  // a b plus the bias
    output logic signed [ProdW-1:0] prod_im_o,
    output logic signed [ProdW-1:0] pole_re_o,  // (a b + 2^(13 + pole)) >>> pole
    output logic signed [ProdW-1:0] pole_im_o
);

  localparam int unsigned Digits = OperandAW / 2;  // radix-4 digits of a
  localparam int unsigned PickW = OperandBW + 1;  // b or 2 b
  localparam int unsigned Rows = Digits + 1;
  localparam logic signed [ProdW-1:0] ZeroHalf = ProdW'(1) <<< (ZeroFracW - 1);

  // Every digit row is offset by 2^18 to make it unsigned, and the sum of
  // those offsets is taken back by a constant in the last row.
  function automatic logic [ProdW-1:0] row_offsets();
    logic [ProdW-1:0] total;
    total = '0;
    for (int digit = 0; digit < Digits; digit++) begin
      total = total - (ProdW'(1) << (PickW - 1 + 2 * digit));
    end
    return total;
  endfunction

  localparam logic [ProdW-1:0] OffsetBack = row_offsets();

  // A product is kept as a sum and a carry word, whose sum modulo 2^ProdW is
  // the product.
  typedef struct packed {
    logic [ProdW-1:0] sum;
    logic [ProdW-1:0] carry;
  } redundant_t;

  function automatic redundant_t compress(logic [ProdW-1:0] x, logic [ProdW-1:0] y,
                                          logic [ProdW-1:0] z);
    redundant_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // RADIX-4 BOOTH ROWS
  // A digit picks 0, b or 2 b and inverts it when negative. The one that
  // completes the negation goes into the last row at the digit's weight.
  function automatic redundant_t booth_product(logic signed [OperandAW-1:0] a,
                                               logic signed [OperandBW-1:0] b);
    logic [  ProdW-1:0] row      [Rows];
    logic [OperandAW:0] a_ext;
    logic [    PickW:0] b_ext;
    redundant_t         level1   [   3];
    redundant_t         level2   [   2];
    redundant_t         level3;

    a_ext      = {a, 1'b0};
    b_ext      = {b[OperandBW-1], b, 1'b0};
    row[Digits] = OffsetBack;
    for (int digit = 0; digit < Digits; digit++) begin
      logic [2:0] group;
      logic one;
      logic two;
      logic negative;
      logic [PickW-1:0] pick;
      group    = a_ext[2*digit+:3];
      one      = group[1] ^ group[0];
      two      = group == 3'b011 || group == 3'b100;
      negative = group[2];
      for (int index = 0; index < PickW; index++) begin
        pick[index] = (one && b_ext[index+1]) || (two && b_ext[index]);
      end
      pick                  = pick ^ {PickW{negative}};
      pick[PickW-1]         = !pick[PickW-1];
      row[digit]            = ProdW'(pick) << (2 * digit);
      row[Digits][2*digit] = negative;
    end

    // 9 rows, then 6, 4, 3 and 2
    for (int group = 0; group < 3; group++) begin
      level1[group] = compress(row[3*group], row[3*group+1], row[3*group+2]);
    end
    level2[0] = compress(level1[0].sum, level1[0].carry, level1[1].sum);
    level2[1] = compress(level1[1].carry, level1[2].sum, level1[2].carry);
    level3    = compress(level2[0].sum, level2[0].carry, level2[1].sum);
    return compress(level3.sum, level3.carry, level2[1].carry);
  endfunction

  // PARTIAL PRODUCTS
  redundant_t              re_re_q;
  redundant_t              im_im_q;
  redundant_t              re_im_q;
  redundant_t              im_re_q;
  logic signed [BiasW-1:0] bias_re_q;
  logic signed [BiasW-1:0] bias_im_q;
  logic        [PoleW-1:0] pole_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_re_q   <= '0;
      im_im_q   <= '0;
      re_im_q   <= '0;
      im_re_q   <= '0;
      bias_re_q <= '0;
      bias_im_q <= '0;
      pole_q    <= '0;
    end else begin
      re_re_q   <= booth_product(a_re_i, b_re_i);
      im_im_q   <= booth_product(a_im_i, b_im_i);
      re_im_q   <= booth_product(a_re_i, b_im_i);
      im_re_q   <= booth_product(a_im_i, b_re_i);
      bias_re_q <= bias_re_i;
      bias_im_q <= bias_im_i;
      pole_q    <= pole_i;
    end
  end

  // SUMS
  function automatic logic signed [ProdW-1:0] join_partial(redundant_t value);
    return value.sum + value.carry;
  endfunction

  logic signed [ProdW-1:0] pole_add;
  logic signed [ProdW-1:0] sum_re;
  logic signed [ProdW-1:0] sum_im;

  assign pole_add = ZeroHalf <<< pole_q;
  assign sum_re   = join_partial(re_re_q) - join_partial(im_im_q);
  assign sum_im   = join_partial(re_im_q) + join_partial(im_re_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_re_o <= '0;
      prod_im_o <= '0;
      pole_re_o <= '0;
      pole_im_o <= '0;
    end else begin
      prod_re_o <= sum_re + ProdW'(bias_re_q);
      prod_im_o <= sum_im + ProdW'(bias_im_q);
      pole_re_o <= (sum_re + pole_add) >>> pole_q;
      pole_im_o <= (sum_im + pole_add) >>> pole_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic signed [ProdW-1:0] direct_re;
  logic signed [ProdW-1:0] direct_im;
  logic signed [ProdW-1:0] expect_re_q[2];
  logic signed [ProdW-1:0] expect_im_q[2];
  logic        [      1:0] filled_q;

  assign direct_re = ProdW'(a_re_i) * ProdW'(b_re_i) - ProdW'(a_im_i) * ProdW'(b_im_i) +
                     ProdW'(bias_re_i);
  assign direct_im = ProdW'(a_re_i) * ProdW'(b_im_i) + ProdW'(a_im_i) * ProdW'(b_re_i) +
                     ProdW'(bias_im_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      filled_q <= {filled_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    expect_re_q <= '{direct_re, expect_re_q[0]};
    expect_im_q <= '{direct_im, expect_im_q[0]};
  end

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      filled_q[1] |-> prod_re_o == expect_re_q[1] && prod_im_o == expect_im_q[1])
  else $error("Booth product differs from the direct product");
  /* verilator lint_on SYNCASYNCNET */
`endif

  // PARAMETER CHECKS
  if (OperandAW != 16) begin : g_bad_rows
    $error("svr_dfe_mul reduces exactly nine Booth rows, so the a operand must be 16 bits");
  end

endmodule
