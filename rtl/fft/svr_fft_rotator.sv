// Twiddle rotation after the second butterfly of a radix-2^2 pair.
module svr_fft_rotator #(
    parameter int unsigned Log2Span = 2,  // span of the butterfly in front
    parameter int unsigned FrameW = 15,
    parameter int unsigned SampleW = 16,
    parameter int unsigned CircleW = 15,  // twiddle index bits, a full turn is 2^CircleW
    parameter int unsigned FineW = 6,  // index bits resolved by the fine table
    localparam bit Fine = int'(CircleW) - 2 - int'(Log2Span) < int'(FineW),
    localparam int unsigned LeadSteps = Fine ? 7 : 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [ FrameW-1:0] last_pos_i,
    input  logic                      headed_i,      // the pair's first butterfly is in use
    input  logic                      lead_i,        // LeadSteps clocks before first_i
    input  logic                      first_i,
    input  logic        [ FrameW-1:0] scale_i,
    input  logic                      parity_i,
    input  logic signed [SampleW-1:0] re_i,
    input  logic signed [SampleW-1:0] im_i,
    output logic                      first_o,
    output logic        [ FrameW-1:0] scale_o,
    output logic                      parity_o,
    output logic signed [SampleW-1:0] re_o,
    output logic signed [SampleW-1:0] im_o,
    output logic                      clip_o,
    output logic                      clip_parity_o
);

  localparam int unsigned PosW = Log2Span + 2;
  localparam int unsigned CoarseW = CircleW - 2 - FineW;
  localparam int unsigned TwiddleW = 18;
  localparam int unsigned MulSteps = 3;
  localparam int signed IndexShift = int'(CircleW) - int'(PosW);

  // TWIDDLE POSITION
  // The counter restarts at lead_i, so it runs LeadSteps clocks ahead of the
  // samples and each twiddle is ready when its sample arrives. A position
  // with bit Log2Span set came out of this pair's second butterfly as a
  // difference, and one with the next bit set out of its first butterfly.
  logic [    PosW-1:0] twiddle_count_q;
  logic [    PosW-1:0] twiddle_pos;
  logic [Log2Span-1:0] step;
  logic                low_difference;
  logic                high_difference;
  logic [    PosW-1:0] exponent;
  logic [ CircleW-1:0] index;

  assign twiddle_pos = lead_i ? '0 : twiddle_count_q;
  assign step = twiddle_pos[Log2Span-1:0];
  assign low_difference = twiddle_pos[Log2Span];
  assign high_difference = headed_i && twiddle_pos[Log2Span+1];
  assign exponent = (low_difference ? PosW'({step, 1'b0}) : '0) + (high_difference ? PosW'(step) : '0);

  if (IndexShift >= 0) begin : g_scale_up
    assign index = CircleW'(exponent) << IndexShift;
  end else begin : g_scale_down
    // Only the first stage of the largest transform lands here. It is never
    // headed, so the exponent is even and halving it is exact.
    assign index = CircleW'(exponent >> 1);
    logic unused_low;
    assign unused_low = exponent[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twiddle_count_q <= '0;
    end else begin
      twiddle_count_q <= twiddle_pos + 1'b1;
    end
  end

  // TABLE LOOKUP
  logic        [ CircleW-1:0] index_q;
  logic        [         1:0] quadrant_q;
  logic signed [TwiddleW-1:0] coarse_cos;
  logic signed [TwiddleW-1:0] coarse_sin;
  logic signed [TwiddleW-1:0] turn_cos;
  logic signed [TwiddleW-1:0] turn_sin;
  logic        [         1:0] turn_quadrant;

  always_ff @(posedge clk) begin
    index_q    <= index;
    quadrant_q <= index_q[CircleW-1-:2];
  end

  svr_fft_twiddle_rom #(
      .Fine(1'b0)
  ) u_coarse (
      .clk    (clk),
      .index_i(index_q[CircleW-3-:CoarseW]),
      .cos_o  (coarse_cos),
      .sin_o  (coarse_sin)
  );

  if (Fine) begin : g_fine
    localparam int unsigned CombineSteps = MulSteps + 1;

    logic signed [TwiddleW-1:0] fine_cos;
    logic signed [TwiddleW-1:0] fine_sin;
    logic signed [TwiddleW-1:0] coarse_cos_q;
    logic signed [TwiddleW-1:0] coarse_sin_q;
    logic signed [TwiddleW-1:0] fine_cos_q;
    logic signed [TwiddleW-1:0] fine_sin_q;
    logic signed [TwiddleW-1:0] fine_cos_negated_q;
    logic signed [TwiddleW-1:0] fine_sin_negated_q;
    logic        [         1:0] quadrant_line_q    [CombineSteps];
    logic                       unused_clip;

    svr_fft_twiddle_rom #(
        .Fine(1'b1)
    ) u_fine (
        .clk    (clk),
        .index_i(index_q[FineW-1:0]),
        .cos_o  (fine_cos),
        .sin_o  (fine_sin)
    );

    // TABLE OPERANDS
    // The fine point is registered with both signs, so that each register of
    // it feeds one product. Table values lie within 2^16 and negate exactly.
    always_ff @(posedge clk) begin
      coarse_cos_q       <= coarse_cos;
      coarse_sin_q       <= coarse_sin;
      fine_cos_q         <= fine_cos;
      fine_sin_q         <= fine_sin;
      fine_cos_negated_q <= -fine_cos;
      fine_sin_negated_q <= -fine_sin;
    end

    // The angles add, so the product of the two table points is formed with
    // the sines taken as imaginary parts.
    svr_fft_cmul #(
        .AWidth  (TwiddleW),
        .BWidth  (TwiddleW),
        .Shift   (16),
        .OutWidth(TwiddleW)
    ) u_combine (
        .clk           (clk),
        .a_re_i        (coarse_cos_q),
        .a_im_i        (coarse_sin_q),
        .b_re_i        (fine_cos_q),
        .b_im_i        (fine_sin_q),
        .b_re_negated_i(fine_cos_negated_q),
        .b_im_negated_i(fine_sin_negated_q),
        .re_o          (turn_cos),
        .im_o          (turn_sin),
        .clip_o        (unused_clip)
    );

    always_ff @(posedge clk) begin
      quadrant_line_q[0] <= quadrant_q;
      for (int unsigned tap = 1; tap < CombineSteps; tap++) begin
        quadrant_line_q[tap] <= quadrant_line_q[tap-1];
      end
    end

    assign turn_quadrant = quadrant_line_q[CombineSteps-1];
  end else begin : g_coarse_only
    logic [FineW-1:0] unused_fine;
    assign unused_fine   = index_q[FineW-1:0];
    assign turn_cos      = coarse_cos;
    assign turn_sin      = coarse_sin;
    assign turn_quadrant = quadrant_q;
  end

  // QUADRANT
  // The twiddle is exp(-j*angle), so the sine goes in negated before the
  // quadrant turns the point by a multiple of -j. The twiddle is also kept
  // negated, one register per product.
  logic signed [TwiddleW-1:0] twiddle_re_q;
  logic signed [TwiddleW-1:0] twiddle_im_q;
  logic signed [TwiddleW-1:0] twiddle_re_negated_q;
  logic signed [TwiddleW-1:0] twiddle_im_negated_q;

  always_ff @(posedge clk) begin
    unique case (turn_quadrant)
      2'd0: begin
        twiddle_re_q         <= turn_cos;
        twiddle_im_q         <= -turn_sin;
        twiddle_re_negated_q <= -turn_cos;
        twiddle_im_negated_q <= turn_sin;
      end
      2'd1: begin
        twiddle_re_q         <= -turn_sin;
        twiddle_im_q         <= -turn_cos;
        twiddle_re_negated_q <= turn_sin;
        twiddle_im_negated_q <= turn_cos;
      end
      2'd2: begin
        twiddle_re_q         <= -turn_cos;
        twiddle_im_q         <= turn_sin;
        twiddle_re_negated_q <= turn_cos;
        twiddle_im_negated_q <= -turn_sin;
      end
      default: begin
        twiddle_re_q         <= turn_sin;
        twiddle_im_q         <= turn_cos;
        twiddle_re_negated_q <= -turn_sin;
        twiddle_im_negated_q <= -turn_cos;
      end
    endcase
  end

  // ROTATION
  logic clip;

  svr_fft_cmul #(
      .AWidth  (SampleW),
      .BWidth  (TwiddleW),
      .Shift   (16),
      .OutWidth(SampleW)
  ) u_rotate (
      .clk           (clk),
      .a_re_i        (re_i),
      .a_im_i        (im_i),
      .b_re_i        (twiddle_re_q),
      .b_im_i        (twiddle_im_q),
      .b_re_negated_i(twiddle_re_negated_q),
      .b_im_negated_i(twiddle_im_negated_q),
      .re_o          (re_o),
      .im_o          (im_o),
      .clip_o        (clip)
  );

  // FRAME TRACKING
  logic [  FrameW-1:0] count_q;
  logic [  FrameW-1:0] pos;
  logic                active_q;
  logic                active;
  logic [  FrameW-1:0] scale_q;
  logic                parity_q;
  logic                parity;
  logic [MulSteps-1:0] first_line_q;
  logic [MulSteps-1:0] valid_line_q;
  logic [MulSteps-1:0] parity_line_q;

  assign pos    = first_i ? '0 : count_q;
  assign active = first_i || active_q;
  assign parity = first_i ? parity_i : parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      active_q      <= 1'b0;
      scale_q       <= '0;
      parity_q      <= 1'b0;
      first_line_q  <= '0;
      valid_line_q  <= '0;
      parity_line_q <= '0;
    end else begin
      if (active) begin
        count_q <= pos + 1'b1;
      end
      active_q <= active && pos != last_pos_i;
      if (first_i) begin
        scale_q  <= scale_i;
        parity_q <= parity_i;
      end
      first_line_q  <= {first_line_q[MulSteps-2:0], first_i};
      valid_line_q  <= {valid_line_q[MulSteps-2:0], active};
      parity_line_q <= {parity_line_q[MulSteps-2:0], parity};
    end
  end

  assign first_o       = first_line_q[MulSteps-1];
  assign scale_o       = scale_q;
  assign parity_o      = parity_q;
  assign clip_o        = clip && valid_line_q[MulSteps-1];
  assign clip_parity_o = parity_line_q[MulSteps-1];

  // PARAMETER CHECKS
  if (Log2Span < 2 || Log2Span % 2 != 0 || PosW > CircleW + 1) begin : g_bad_span
    $error("svr_fft_rotator needs an even span from 2 up to the full circle");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) lead_i |-> ##LeadSteps first_i)
  else $error("twiddle lead is not %0d clocks ahead of the frame", LeadSteps);

  assert property (@(posedge clk) disable iff (!rst_n) first_i |-> !active_q)
  else $error("frame started before the previous one ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      twiddle_re_negated_q == -twiddle_re_q && twiddle_im_negated_q == -twiddle_im_q)
  else $error("negated twiddle copy disagrees with the twiddle");

  if (Fine) begin : g_fine_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        g_fine.fine_cos_negated_q == -g_fine.fine_cos_q
        && g_fine.fine_sin_negated_q == -g_fine.fine_sin_q)
    else $error("negated fine table copy disagrees with the table");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
