// Radix-2 butterfly stage of the FFT pipeline with block scaling and saturation.
module svr_fft_stage #(
    parameter int unsigned Log2Span = 0,  // butterfly distance is 2^Log2Span
    parameter int unsigned FrameW = 15,  // frame position bits
    parameter int unsigned LeadSteps = 0,  // lead_o this many clocks before first_o, 0 for none
    parameter int unsigned SampleW = 16,
    parameter int unsigned RamMinSpan = 256  // spans from here up keep their delay line in RAM
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [ FrameW-1:0] last_pos_i,    // frame length minus one
    input  logic                      headed_i,      // the stage before this one is in use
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
    output logic                      lead_o,
    output logic        [        1:0] clip_o,        // upper and lower output clipped
    output logic                      clip_parity_o
);

  localparam int unsigned Span = 1 << Log2Span;
  localparam int unsigned Pipe = 2;
  localparam bit FeedForward = Log2Span == 0;
  localparam bit Bf2ii = Log2Span % 2 == 0;
  localparam bit HasRotateJ = Bf2ii && Log2Span + 1 < FrameW;
  localparam int unsigned RawW = SampleW + 1;
  localparam logic [FrameW-1:0] FirstOutPos = FrameW'(Span);
  localparam logic [FrameW-1:0] LeadPos = FrameW'(Span + Pipe - LeadSteps);
  localparam logic signed [SampleW-1:0] Limit = SampleW'((1 << (SampleW - 1)) - 1);
  localparam logic signed [RawW:0] WideLimit = (RawW + 1)'(Limit);
  localparam logic signed [RawW:0] WideOne = (RawW + 1)'(1);

  typedef struct packed {
    logic signed [RawW-1:0] re;
    logic signed [RawW-1:0] im;
  } raw_t;

  typedef struct packed {
    logic signed [SampleW-1:0] re;
    logic signed [SampleW-1:0] im;
  } sample_t;

  typedef struct packed {
    logic upper_finish;  // the upper value is a butterfly result
    logic lower_finish;
    logic scale;
    logic first;
    logic parity;
  } control_t;

  // FRAME POSITION
  // The half and -j flags of the next position are registered. Both are low
  // whenever no frame is active, and a frame only starts then, so the
  // butterfly selects need not wait for first_i.
  logic [FrameW-1:0] count_q;
  logic [FrameW-1:0] pos;
  logic [FrameW-1:0] next_count;
  logic              active_q;
  logic              active;
  logic              next_active;
  logic              pending_q;
  logic              pending;
  logic [FrameW-1:0] scale_q;
  logic              parity_q;
  logic              half_q;
  logic              second_half;
  logic              rotate_j;

  assign pos         = first_i ? '0 : count_q;
  assign active      = first_i || active_q;
  assign pending     = first_i || pending_q;
  assign next_count  = active ? pos + 1'b1 : count_q;
  assign next_active = active && pos != last_pos_i;
  assign second_half = half_q;

  if (HasRotateJ) begin : g_rotate_j
    logic rotate_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rotate_q <= 1'b0;
      end else begin
        rotate_q <= headed_i && next_active && next_count[Log2Span] && next_count[Log2Span+1];
      end
    end

    assign rotate_j = rotate_q;
  end else begin : g_no_rotate_j
    logic unused_headed;
    assign unused_headed = headed_i;
    assign rotate_j      = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      active_q  <= 1'b0;
      half_q    <= 1'b0;
      pending_q <= 1'b0;
      scale_q   <= '0;
      parity_q  <= 1'b0;
    end else begin
      count_q   <= next_count;
      active_q  <= next_active;
      half_q    <= next_active && next_count[Log2Span];
      pending_q <= pending && pos != FirstOutPos;
      if (first_i) begin
        scale_q  <= scale_i;
        parity_q <= parity_i;
      end
    end
  end

  assign scale_o  = scale_q;
  assign parity_o = parity_q;

  if (LeadSteps > 0) begin : g_lead
    assign lead_o = pending && pos == LeadPos;
  end else begin : g_no_lead
    assign lead_o = 1'b0;
  end

  // BUTTERFLY
  sample_t feedback;
  raw_t    stored;
  raw_t    incoming;
  raw_t    sum;
  raw_t    difference;
  raw_t    upper_raw;
  raw_t    lower_raw;
  logic    upper_finish;
  logic    lower_finish;

  assign stored.re = RawW'(feedback.re);
  assign stored.im = RawW'(feedback.im);

  // The -j factor of the second butterfly of a radix-2^2 pair is applied to
  // the incoming sample, which never enters the delay line. Both forms of
  // the sum and difference are formed and one is selected, so no negation
  // sits in front of the adders.
  raw_t sum_j;
  raw_t difference_j;

  assign incoming.re = RawW'(re_i);
  assign incoming.im = RawW'(im_i);

  assign sum_j.re = stored.re + incoming.im;
  assign sum_j.im = stored.im - incoming.re;
  assign difference_j.re = stored.re - incoming.im;
  assign difference_j.im = stored.im + incoming.re;

  assign sum.re = rotate_j ? sum_j.re : stored.re + incoming.re;
  assign sum.im = rotate_j ? sum_j.im : stored.im + incoming.im;
  assign difference.re = rotate_j ? difference_j.re : stored.re - incoming.re;
  assign difference.im = rotate_j ? difference_j.im : stored.im - incoming.im;

  // OPERAND STORAGE
  sample_t lower_q;

  if (FeedForward) begin : g_pair
    // A span of one leaves no room for pipeline registers in a feedback loop,
    // so this stage keeps the first sample of each pair and the pending
    // difference in registers of their own.
    sample_t held_q;
    raw_t    difference_q;
    logic    difference_due_q;

    always_ff @(posedge clk) begin
      held_q       <= '{re: re_i, im: im_i};
      difference_q <= difference;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        difference_due_q <= 1'b0;
      end else begin
        difference_due_q <= second_half;
      end
    end

    logic unused_lower;
    assign unused_lower = ^lower_q;
    assign feedback     = held_q;
    assign upper_raw    = second_half ? sum : difference_q;
    assign lower_raw    = '0;
    assign upper_finish = second_half || difference_due_q;
    assign lower_finish = 1'b0;
  end else begin : g_feedback
    // The delay line and the two pipeline registers together hold one span.
    svr_fft_delay #(
        .Length(Span - Pipe),
        .Width (2 * SampleW),
        .Ram   (Span >= RamMinSpan)
    ) u_delay (
        .clk   (clk),
        .rst_n (rst_n),
        .data_i(lower_q),
        .data_o(feedback)
    );

    assign upper_raw    = second_half ? sum : stored;
    assign lower_raw    = second_half ? difference : '{re: RawW'(re_i), im: RawW'(im_i)};
    assign upper_finish = second_half;
    assign lower_finish = second_half;
  end

  // FIRST PIPELINE REGISTER
  raw_t     upper_raw_q;
  raw_t     lower_raw_q;
  control_t control_q;

  always_ff @(posedge clk) begin
    upper_raw_q <= upper_raw;
    lower_raw_q <= lower_raw;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= '0;
    end else begin
      control_q <= '{
          upper_finish: upper_finish,
          lower_finish: lower_finish,
          scale: scale_q[Log2Span],
          first: pending && pos == FirstOutPos,
          parity: parity_q
      };
    end
  end

  // SCALE AND SATURATE
  function automatic logic [SampleW:0] finish(logic signed [RawW-1:0] value, logic butterfly,
                                              logic scale);
    logic signed [RawW:0] wide;
    logic signed [RawW:0] scaled;
    wide   = (RawW + 1)'(value);
    scaled = scale ? (wide + WideOne) >>> 1 : wide;
    if (!butterfly) begin
      return {1'b0, value[SampleW-1:0]};
    end
    if (scaled > WideLimit) begin
      return {1'b1, Limit};
    end
    if (scaled < -WideLimit) begin
      return {1'b1, -Limit};
    end
    return {1'b0, scaled[SampleW-1:0]};
  endfunction

  logic [SampleW:0] upper_re;
  logic [SampleW:0] upper_im;
  logic [SampleW:0] lower_re;
  logic [SampleW:0] lower_im;

  assign upper_re = finish(upper_raw_q.re, control_q.upper_finish, control_q.scale);
  assign upper_im = finish(upper_raw_q.im, control_q.upper_finish, control_q.scale);
  assign lower_re = finish(lower_raw_q.re, control_q.lower_finish, control_q.scale);
  assign lower_im = finish(lower_raw_q.im, control_q.lower_finish, control_q.scale);

  // SECOND PIPELINE REGISTER
  sample_t upper_q;

  always_ff @(posedge clk) begin
    upper_q <= '{re: upper_re[SampleW-1:0], im: upper_im[SampleW-1:0]};
    lower_q <= '{re: lower_re[SampleW-1:0], im: lower_im[SampleW-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_o       <= 1'b0;
      clip_o        <= '0;
      clip_parity_o <= 1'b0;
    end else begin
      first_o <= control_q.first;
      clip_o <= {upper_re[SampleW] || upper_im[SampleW], lower_re[SampleW] || lower_im[SampleW]};
      clip_parity_o <= control_q.parity;
    end
  end

  assign re_o = upper_q.re;
  assign im_o = upper_q.im;

  // PARAMETER CHECKS
  if (Log2Span >= FrameW) begin : g_bad_span
    $error("svr_fft_stage span does not fit the frame");
  end
  if (LeadSteps > Span + Pipe || (LeadSteps > 0 && LeadSteps < Pipe)) begin : g_bad_lead
    $error("svr_fft_stage cannot lead its output by %0d clocks", LeadSteps);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) first_i |-> !active_q)
  else $error("frame started before the previous one ended");

  assert property (@(posedge clk) disable iff (!rst_n) second_half == (active && pos[Log2Span]))
  else $error("registered half flag disagrees with the position");

  assert property (@(posedge clk) disable iff (!rst_n) !active_q |-> !half_q && !rotate_j)
  else $error("butterfly flags set outside a frame");

  assert property (@(posedge clk) disable iff (!rst_n) lead_o |-> active)
  else $error("lead outside a frame");

  assert property (@(posedge clk) disable iff (!rst_n) clip_o != '0 |-> $past(
      second_half, Pipe
  ) || $past(
      second_half, Pipe + 1
  ))
  else $error("clip counted outside a butterfly");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
