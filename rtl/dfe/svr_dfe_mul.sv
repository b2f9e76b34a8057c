// Two-stage complex multiplier of one band, shared by its notches and its requantizer.
module svr_dfe_mul
  import svr_dfe_pkg::*;
#(
    parameter int unsigned LowW = 9  // low slice of b, multiplied apart from the high slice
) (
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

  localparam int unsigned HighW = OperandBW - LowW;
  localparam int unsigned LowProductW = OperandAW + LowW + 1;
  localparam int unsigned HighProductW = OperandAW + HighW;
  localparam logic signed [ProdW-1:0] ZeroHalf = ProdW'(1) <<< (ZeroFracW - 1);

  typedef struct packed {
    logic signed [LowProductW-1:0]  low;
    logic signed [HighProductW-1:0] high;
  } partial_t;

  // SPLIT OPERANDS
  logic signed [LowW:0]    b_re_low;
  logic signed [LowW:0]    b_im_low;
  logic signed [HighW-1:0] b_re_high;
  logic signed [HighW-1:0] b_im_high;

  assign b_re_low  = $signed({1'b0, b_re_i[LowW-1:0]});
  assign b_im_low  = $signed({1'b0, b_im_i[LowW-1:0]});
  assign b_re_high = b_re_i[OperandBW-1:LowW];
  assign b_im_high = b_im_i[OperandBW-1:LowW];

  // PARTIAL PRODUCTS
  partial_t                re_re_q;
  partial_t                im_im_q;
  partial_t                re_im_q;
  partial_t                im_re_q;
  logic signed [BiasW-1:0] bias_re_q;
  logic signed [BiasW-1:0] bias_im_q;
  logic        [PoleW-1:0] pole_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_re_q <= '0;
      im_im_q <= '0;
      re_im_q <= '0;
      im_re_q   <= '0;
      bias_re_q <= '0;
      bias_im_q <= '0;
      pole_q    <= '0;
    end else begin
      re_re_q.low  <= a_re_i * b_re_low;
      re_re_q.high <= a_re_i * b_re_high;
      im_im_q.low  <= a_im_i * b_im_low;
      im_im_q.high <= a_im_i * b_im_high;
      re_im_q.low  <= a_re_i * b_im_low;
      re_im_q.high <= a_re_i * b_im_high;
      im_re_q.low  <= a_im_i * b_re_low;
      im_re_q.high <= a_im_i * b_re_high;
      bias_re_q    <= bias_re_i;
      bias_im_q    <= bias_im_i;
      pole_q       <= pole_i;
    end
  end

  // SUMS
  function automatic logic signed [ProdW-1:0] join_partial(partial_t value);
    return (ProdW'(value.high) <<< LowW) + ProdW'(value.low);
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
  else $error("split product differs from the direct product");
  /* verilator lint_on SYNCASYNCNET */
`endif

  // PARAMETER CHECKS
  if (LowW == 0 || LowW >= OperandBW) begin : g_bad_split
    $error("svr_dfe_mul split does not fit the operand");
  end

endmodule
