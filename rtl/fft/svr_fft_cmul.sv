// Complex multiply in three stages with round-half-up and symmetric saturation.
module svr_fft_cmul #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 18,
    parameter int unsigned LowW = 9,  // low slice of b, multiplied apart from the high slice
    parameter int unsigned Shift = 16,  // fraction bits dropped by rounding
    parameter int unsigned OutWidth = 16
) (
    input  logic                       clk,
    input  logic signed [  AWidth-1:0] a_re_i,
    input  logic signed [  AWidth-1:0] a_im_i,
    input  logic signed [  BWidth-1:0] b_re_i,
    input  logic signed [  BWidth-1:0] b_im_i,
    output logic signed [OutWidth-1:0] re_o,
    output logic signed [OutWidth-1:0] im_o,
    output logic                       clip_o
);

  localparam int unsigned HighW = BWidth - LowW;
  localparam int unsigned LowProductW = AWidth + LowW + 1;
  localparam int unsigned HighProductW = AWidth + HighW;
  localparam int unsigned SumW = AWidth + BWidth + 1;
  localparam int unsigned RoundedW = SumW - Shift;
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (Shift - 1);
  localparam logic signed [RoundedW-1:0] Limit = RoundedW'((1 << (OutWidth - 1)) - 1);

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
  assign b_re_high = b_re_i[BWidth-1:LowW];
  assign b_im_high = b_im_i[BWidth-1:LowW];

  // PARTIAL PRODUCTS
  partial_t re_re_q;
  partial_t im_im_q;
  partial_t re_im_q;
  partial_t im_re_q;

  always_ff @(posedge clk) begin
    re_re_q.low  <= a_re_i * b_re_low;
    re_re_q.high <= a_re_i * b_re_high;
    im_im_q.low  <= a_im_i * b_im_low;
    im_im_q.high <= a_im_i * b_im_high;
    re_im_q.low  <= a_re_i * b_im_low;
    re_im_q.high <= a_re_i * b_im_high;
    im_re_q.low  <= a_im_i * b_re_low;
    im_re_q.high <= a_im_i * b_re_high;
  end

  // FULL PRODUCTS
  logic signed [SumW-1:0] re_sum_q;
  logic signed [SumW-1:0] im_sum_q;

  function automatic logic signed [SumW-1:0] join_partial(partial_t value);
    return (SumW'(value.high) <<< LowW) + SumW'(value.low);
  endfunction

  always_ff @(posedge clk) begin
    re_sum_q <= join_partial(re_re_q) - join_partial(im_im_q);
    im_sum_q <= join_partial(re_im_q) + join_partial(im_re_q);
  end

  // ROUND AND SATURATE
  logic signed [RoundedW-1:0] re_rounded;
  logic signed [RoundedW-1:0] im_rounded;
  logic                       re_clip;
  logic                       im_clip;

  assign re_rounded = RoundedW'((re_sum_q + Half) >>> Shift);
  assign im_rounded = RoundedW'((im_sum_q + Half) >>> Shift);
  assign re_clip    = re_rounded > Limit || re_rounded < -Limit;
  assign im_clip    = im_rounded > Limit || im_rounded < -Limit;

  always_ff @(posedge clk) begin
    re_o   <= re_clip ? (re_rounded[RoundedW-1] ? -OutWidth'(Limit) : OutWidth'(Limit)) : OutWidth'(re_rounded);
    im_o   <= im_clip ? (im_rounded[RoundedW-1] ? -OutWidth'(Limit) : OutWidth'(Limit)) : OutWidth'(im_rounded);
    clip_o <= re_clip || im_clip;
  end

  // PARAMETER CHECKS
  if (LowW == 0 || LowW >= BWidth || Shift == 0 || RoundedW < OutWidth) begin : g_bad_widths
    $error("svr_fft_cmul widths do not fit");
  end

endmodule
