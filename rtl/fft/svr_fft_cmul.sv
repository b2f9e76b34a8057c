// Complex multiply in three stages with round-half-up and symmetric saturation.
module svr_fft_cmul #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 18,
    parameter int unsigned Shift = 16,  // fraction bits dropped by rounding
    parameter int unsigned OutWidth = 16
) (
    input  logic                       clk,
    input  logic signed [  AWidth-1:0] a_re_i,          // registered by the caller
    input  logic signed [  AWidth-1:0] a_im_i,
    input  logic signed [  BWidth-1:0] b_re_i,
    input  logic signed [  BWidth-1:0] b_im_i,
    input  logic signed [  BWidth-1:0] b_re_negated_i,  // -b_re_i from a register of its own
    input  logic signed [  BWidth-1:0] b_im_negated_i,
    output logic signed [OutWidth-1:0] re_o,
    output logic signed [OutWidth-1:0] im_o,
    output logic                       clip_o
);

  localparam int unsigned ProductW = AWidth + BWidth;
  localparam int unsigned Slices = 4;  // wider slices of an 18-bit operand miss the clock
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned RoundedW = SumW - Shift;
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (Shift - 1);
  localparam logic signed [RoundedW-1:0] Limit = RoundedW'((1 << (OutWidth - 1)) - 1);

  // PRODUCTS
  // Every b register feeds one product only, which halves its load. The real
  // part adds a_im * -b_im and the imaginary part subtracts a_im * -b_re, so
  // the sums are those of the plain complex product.
  logic [ProductW-1:0] re_re;
  logic [ProductW-1:0] im_im;
  logic [ProductW-1:0] re_im;
  logic [ProductW-1:0] im_re;

  svr_mul #(
      .AW    (AWidth),
      .BW    (BWidth),
      .Signed(1'b1),
      .Slices(Slices)
  ) u_re_re (
      .clk(clk),
      .a_i(a_re_i),
      .b_i(b_re_i),
      .p_o(re_re)
  );

  svr_mul #(
      .AW    (AWidth),
      .BW    (BWidth),
      .Signed(1'b1),
      .Slices(Slices)
  ) u_im_im (
      .clk(clk),
      .a_i(a_im_i),
      .b_i(b_im_negated_i),
      .p_o(im_im)
  );

  svr_mul #(
      .AW    (AWidth),
      .BW    (BWidth),
      .Signed(1'b1),
      .Slices(Slices)
  ) u_re_im (
      .clk(clk),
      .a_i(a_re_i),
      .b_i(b_im_i),
      .p_o(re_im)
  );

  svr_mul #(
      .AW    (AWidth),
      .BW    (BWidth),
      .Signed(1'b1),
      .Slices(Slices)
  ) u_im_re (
      .clk(clk),
      .a_i(a_im_i),
      .b_i(b_re_negated_i),
      .p_o(im_re)
  );

  // ROUND AND SATURATE
  // The rounding constant goes into the same sum as the two products.
  logic signed [    SumW-1:0] re_sum;
  logic signed [    SumW-1:0] im_sum;
  logic signed [RoundedW-1:0] re_rounded;
  logic signed [RoundedW-1:0] im_rounded;
  logic                       re_clip;
  logic                       im_clip;

  assign re_sum     = SumW'($signed(re_re)) + SumW'($signed(im_im)) + Half;
  assign im_sum     = SumW'($signed(re_im)) - SumW'($signed(im_re)) + Half;
  assign re_rounded = RoundedW'(re_sum >>> Shift);
  assign im_rounded = RoundedW'(im_sum >>> Shift);
  assign re_clip    = re_rounded > Limit || re_rounded < -Limit;
  assign im_clip    = im_rounded > Limit || im_rounded < -Limit;

  always_ff @(posedge clk) begin
    re_o   <= re_clip ? (re_rounded[RoundedW-1] ? -OutWidth'(Limit) : OutWidth'(Limit)) : OutWidth'(re_rounded);
    im_o   <= im_clip ? (im_rounded[RoundedW-1] ? -OutWidth'(Limit) : OutWidth'(Limit)) : OutWidth'(im_rounded);
    clip_o <= re_clip || im_clip;
  end

  // PARAMETER CHECKS
  if (Shift == 0 || RoundedW < OutWidth) begin : g_bad_widths
    $error("svr_fft_cmul widths do not fit");
  end

endmodule
