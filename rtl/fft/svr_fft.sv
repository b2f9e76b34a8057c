// Pipelined radix-2^2 single-delay-feedback FFT and inverse FFT with a block exponent per frame.
module svr_fft #(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter type in_t = svr_pkg::svr_fft_in_t,
    parameter type out_t = svr_pkg::svr_fft_out_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  in_t  in_i,
    output logic out_valid_o,
    output out_t out_o
);

  localparam int unsigned Log2Max = Cfg.FftLog2Max;
  localparam int unsigned Log2Min = svr_pkg::FftLog2Min;
  localparam int unsigned FrameW = Log2Max;
  localparam int unsigned SampleW = svr_pkg::FftSampleW;
  localparam int unsigned CircleW = svr_pkg::FftLog2Top;
  localparam int unsigned FineW = 6;
  localparam int unsigned Log2W = 4;
  localparam int unsigned ClipSlots = 3 * FrameW;
  localparam int unsigned ClipCountW = $clog2(ClipSlots + 1);
  localparam int unsigned SaturationW = 16;
  localparam int unsigned IndexW = 16;
  localparam int unsigned InFlightW = 3;
  localparam int unsigned ExponentW = $clog2(FrameW + 1);

  typedef logic [Log2W-1:0] log2_t;
  typedef logic [FrameW-1:0] pos_t;

  typedef struct packed {
    log2_t size_log2;
    logic  inverse;
  } mode_t;

  // Lead of the twiddle counter over the data for the rotator behind span b,
  // or zero when no rotator follows.
  function automatic int unsigned rotator_lead(int unsigned span_log2);
    if (span_log2 < 2 || span_log2 % 2 != 0) begin
      return 0;
    end
    return (int'(CircleW) - 2 - int'(span_log2) < int'(FineW)) ? 7 : 3;
  endfunction

  function automatic pos_t last_pos(log2_t size_log2);
    return pos_t'((1 << size_log2) - 1);
  endfunction

  // Frame stage k of an m-point frame runs on the stage of span 2^(m-1-k).
  function automatic pos_t map_scale(logic [svr_pkg::FftStagesMax-1:0] scale, log2_t size_log2);
    pos_t mapped = '0;
    for (int unsigned span_log2 = 0; span_log2 < FrameW; span_log2++) begin
      if (span_log2 < 32'(size_log2)) begin
        mapped[span_log2] = scale[32'(size_log2)-1-span_log2];
      end
    end
    return mapped;
  endfunction

  function automatic log2_t clamp_size(log2_t size_log2);
    if (32'(size_log2) < Log2Min) begin
      return log2_t'(Log2Min);
    end
    if (32'(size_log2) > Log2Max) begin
      return log2_t'(Log2Max);
    end
    return size_log2;
  endfunction

  // MODE AND ADMISSION
  // A first sample that asks for another mode is taken and held, and the
  // input stays not ready until the pipeline has drained, the mode has
  // switched and the held sample has entered. The ready output therefore
  // comes from registers only.
  logic                  alive_q;
  mode_t                 mode_q;
  mode_t                 request;
  mode_t                 held_request;
  pos_t                  mode_last;
  logic  [InFlightW-1:0] in_flight_q;
  logic                  in_active_q;
  pos_t                  in_pos_q;
  pos_t                  in_pos;
  logic                  frame_parity_q;
  logic                  hold_q;  // a first sample of another mode is held
  logic                  switched_q;  // the held sample's mode is in force
  in_t                   held_q;
  logic                  idle;
  logic                  in_fire;
  logic                  offered_start;
  logic                  mismatch;
  logic                  release_held;
  logic                  start;
  logic                  take;
  logic                  frame_done;
  /* verilator lint_off UNUSEDSIGNAL */  // the frame settings were read with the first sample
  in_t                   entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mode_last = last_pos(mode_q.size_log2);

  // The stages and the output count against a registered copy of the frame
  // length, which is current before any sample of a new mode enters.
  pos_t stage_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_last_q <= last_pos(log2_t'(Log2Max));
    end else begin
      stage_last_q <= mode_last;
    end
  end
  assign request       = '{size_log2: clamp_size(in_i.log2_size), inverse: in_i.inverse};
  assign held_request  = '{size_log2: clamp_size(held_q.log2_size), inverse: held_q.inverse};
  assign idle          = !in_active_q && in_flight_q == '0;
  assign in_ready_o    = alive_q && !hold_q;
  assign in_fire       = in_valid_i && in_ready_o;
  assign offered_start = in_fire && in_i.first && !in_active_q;
  assign mismatch      = request != mode_q;
  assign release_held  = hold_q && switched_q;
  assign start         = (offered_start && !mismatch) || release_held;
  assign take          = start || (in_fire && in_active_q);
  assign in_pos        = start ? '0 : in_pos_q;
  assign entry         = release_held ? held_q : in_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q        <= 1'b0;
      mode_q         <= '{size_log2: log2_t'(Log2Max), inverse: 1'b0};
      in_flight_q    <= '0;
      in_active_q    <= 1'b0;
      in_pos_q       <= '0;
      frame_parity_q <= 1'b0;
      hold_q         <= 1'b0;
      switched_q     <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (offered_start && mismatch) begin
        hold_q <= 1'b1;
      end
      if (hold_q && !switched_q && idle) begin
        mode_q     <= held_request;
        switched_q <= 1'b1;
      end
      if (release_held) begin
        hold_q     <= 1'b0;
        switched_q <= 1'b0;
      end
      if (take) begin
        in_pos_q    <= in_pos + 1'b1;
        in_active_q <= in_pos != mode_last;
      end
      if (start) begin
        frame_parity_q <= !frame_parity_q;
      end
      in_flight_q <= in_flight_q + InFlightW'(start) - InFlightW'(frame_done);
    end
  end

  always_ff @(posedge clk) begin
    if (offered_start) begin
      held_q <= in_i;
    end
  end

  // INPUT REGISTER
  // The inverse transform runs the forward one on swapped rails and swaps the
  // result back, which needs no negation and so cannot overflow.
  logic                      feed_first_q;
  pos_t                      feed_scale_q;
  logic                      feed_parity_q;
  logic signed [SampleW-1:0] feed_re_q;
  logic signed [SampleW-1:0] feed_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_first_q  <= 1'b0;
      feed_scale_q  <= '0;
      feed_parity_q <= 1'b0;
    end else begin
      feed_first_q <= start;
      if (start) begin
        feed_scale_q  <= map_scale(entry.scale, mode_q.size_log2);
        feed_parity_q <= !frame_parity_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    feed_re_q <= mode_q.inverse ? entry.im : entry.re;
    feed_im_q <= mode_q.inverse ? entry.re : entry.im;
  end

  // STAGES
  // Stage b has span 2^b. An m-point frame enters at stage m-1, and the
  // stages above it idle.
  logic                      chain_first   [FrameW];
  pos_t                      chain_scale   [FrameW];
  logic                      chain_parity  [FrameW];
  logic signed [SampleW-1:0] chain_re      [FrameW];
  logic signed [SampleW-1:0] chain_im      [FrameW];
  logic        [        1:0] stage_clip    [FrameW];
  logic                      stage_parity  [FrameW];
  logic                      rotator_clip  [FrameW];
  logic                      rotator_parity[FrameW];

  for (genvar b = 0; b < FrameW; b++) begin : g_stage
    localparam int unsigned Lead = rotator_lead(b);

    logic                      enter;
    logic                      first;
    pos_t                      scale;
    logic                      parity;
    logic signed [SampleW-1:0] re;
    logic signed [SampleW-1:0] im;
    logic                      headed;
    logic                      out_first;
    pos_t                      out_scale;
    logic                      out_parity;
    logic signed [SampleW-1:0] out_re;
    logic signed [SampleW-1:0] out_im;
    logic                      lead;

    // Entry and heading follow the mode a clock late, which is early
    // enough because the mode only changes with the pipeline empty.
    if (b + 1 >= Log2Min) begin : g_entry
      logic enter_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enter_q <= b + 1 == Log2Max;
        end else begin
          enter_q <= 32'(mode_q.size_log2) == b + 1;
        end
      end

      assign enter = enter_q;
    end else begin : g_inner
      assign enter = 1'b0;
    end

    // The top stage idles in a shorter mode, so it must not see the feed's
    // frame start.
    if (b == FrameW - 1) begin : g_feed
      assign first  = enter && feed_first_q;
      assign scale  = feed_scale_q;
      assign parity = feed_parity_q;
      assign re     = feed_re_q;
      assign im     = feed_im_q;
    end else begin : g_chain
      logic bypass;

      // The sample select runs straight into the butterfly adders, so it
      // takes an inverted copy of the entry flag of its own. Being inverted,
      // synthesis cannot merge it with the entry flag.
      if (b + 1 >= Log2Min) begin : g_bypass
        logic bypass_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bypass_q <= b + 1 != Log2Max;
          end else begin
            bypass_q <= 32'(mode_q.size_log2) != b + 1;
          end
        end

        assign bypass = bypass_q;
      end else begin : g_no_bypass
        assign bypass = 1'b1;
      end

      assign first  = enter ? feed_first_q : chain_first[b+1];
      assign scale  = enter ? feed_scale_q : chain_scale[b+1];
      assign parity = enter ? feed_parity_q : chain_parity[b+1];
      assign re     = bypass ? chain_re[b+1] : feed_re_q;
      assign im     = bypass ? chain_im[b+1] : feed_im_q;
    end

    if (b + 1 < FrameW) begin : g_headed
      logic headed_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          headed_q <= 1'b1;
        end else begin
          headed_q <= 32'(mode_q.size_log2) > b + 1;
        end
      end

      assign headed = headed_q;
    end else begin : g_top
      assign headed = 1'b0;
    end

    svr_fft_stage #(
        .Log2Span (b),
        .FrameW   (FrameW),
        .LeadSteps(Lead),
        .SampleW  (SampleW)
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .last_pos_i   (stage_last_q),
        .headed_i     (headed),
        .first_i      (first),
        .scale_i      (scale),
        .parity_i     (parity),
        .re_i         (re),
        .im_i         (im),
        .first_o      (out_first),
        .scale_o      (out_scale),
        .parity_o     (out_parity),
        .re_o         (out_re),
        .im_o         (out_im),
        .lead_o       (lead),
        .clip_o       (stage_clip[b]),
        .clip_parity_o(stage_parity[b])
    );

    if (Lead > 0) begin : g_rotator
      svr_fft_rotator #(
          .Log2Span(b),
          .FrameW  (FrameW),
          .SampleW (SampleW),
          .CircleW (CircleW),
          .FineW   (FineW)
      ) u_rotator (
          .clk          (clk),
          .rst_n        (rst_n),
          .last_pos_i   (stage_last_q),
          .headed_i     (headed),
          .lead_i       (lead),
          .first_i      (out_first),
          .scale_i      (out_scale),
          .parity_i     (out_parity),
          .re_i         (out_re),
          .im_i         (out_im),
          .first_o      (chain_first[b]),
          .scale_o      (chain_scale[b]),
          .parity_o     (chain_parity[b]),
          .re_o         (chain_re[b]),
          .im_o         (chain_im[b]),
          .clip_o       (rotator_clip[b]),
          .clip_parity_o(rotator_parity[b])
      );
    end else begin : g_no_rotator
      logic unused_lead;
      assign unused_lead       = lead;
      assign chain_first[b]    = out_first;
      assign chain_scale[b]    = out_scale;
      assign chain_parity[b]   = out_parity;
      assign chain_re[b]       = out_re;
      assign chain_im[b]       = out_im;
      assign rotator_clip[b]   = 1'b0;
      assign rotator_parity[b] = 1'b0;
    end
  end

  // SATURATION COUNT
  // Each clip is booked to the frame parity it was computed under, so two
  // frames can be in the pipeline at once without mixing their counts. The
  // last clip of a frame leaves the last stage with the frame's last sample
  // and is still in clip_count_q when the count is read, so the reported
  // total adds it and the clear drops it.
  logic [ClipSlots-1:0] clip_even;
  logic [ClipSlots-1:0] clip_odd;
  logic [ClipCountW-1:0] clip_count_q[2];
  logic [SaturationW-1:0] saturation_q[2];
  logic [1:0] saturation_clear;

  always_comb begin
    clip_even = '0;
    clip_odd  = '0;
    for (int unsigned b = 0; b < FrameW; b++) begin
      clip_even[3*b+:2] = stage_parity[b] ? 2'b00 : stage_clip[b];
      clip_odd[3*b+:2]  = stage_parity[b] ? stage_clip[b] : 2'b00;
      clip_even[3*b+2]  = rotator_clip[b] && !rotator_parity[b];
      clip_odd[3*b+2]   = rotator_clip[b] && rotator_parity[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_count_q <= '{default: '0};
      saturation_q <= '{default: '0};
    end else begin
      clip_count_q[0] <= ClipCountW'($countones(clip_even));
      clip_count_q[1] <= ClipCountW'($countones(clip_odd));
      for (int unsigned parity = 0; parity < 2; parity++) begin
        saturation_q[parity] <= saturation_clear[parity] ? '0 :
            add_saturating(saturation_q[parity], clip_count_q[parity]);
      end
    end
  end

  function automatic logic [SaturationW-1:0] add_saturating(logic [SaturationW-1:0] total,
                                                            logic [ClipCountW-1:0] increment);
    logic [SaturationW:0] wide;
    wide = {1'b0, total} + (SaturationW + 1)'(increment);
    return wide[SaturationW] ? '1 : wide[SaturationW-1:0];
  endfunction

  // OUTPUT FRAME
  pos_t                        out_pos_q;
  pos_t                        out_pos;
  logic                        out_active_q;
  logic                        out_active;
  logic                        out_parity_q;
  logic        [ExponentW-1:0] out_exponent_q;
  logic                        staged_valid_q;
  logic                        staged_first_q;
  logic                        staged_last_q;
  pos_t                        staged_pos_q;
  logic                        staged_parity_q;
  logic signed [  SampleW-1:0] staged_re_q;
  logic signed [  SampleW-1:0] staged_im_q;

  assign out_pos    = chain_first[0] ? '0 : out_pos_q;
  assign out_active = chain_first[0] || out_active_q;
  assign frame_done = staged_valid_q && staged_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos_q       <= '0;
      out_active_q    <= 1'b0;
      out_parity_q    <= 1'b0;
      out_exponent_q  <= '0;
      staged_valid_q  <= 1'b0;
      staged_first_q  <= 1'b0;
      staged_last_q   <= 1'b0;
      staged_pos_q    <= '0;
      staged_parity_q <= 1'b0;
    end else begin
      if (out_active) begin
        out_pos_q <= out_pos + 1'b1;
      end
      out_active_q <= out_active && out_pos != stage_last_q;
      if (chain_first[0]) begin
        out_parity_q   <= chain_parity[0];
        out_exponent_q <= ExponentW'($countones(chain_scale[0]));
      end
      staged_valid_q  <= out_active;
      staged_first_q  <= chain_first[0];
      staged_last_q   <= out_active && out_pos == stage_last_q;
      staged_pos_q    <= out_pos;
      staged_parity_q <= chain_first[0] ? chain_parity[0] : out_parity_q;
    end
  end

  always_ff @(posedge clk) begin
    staged_re_q <= chain_re[0];
    staged_im_q <= chain_im[0];
  end

  assign saturation_clear[0] = frame_done && !staged_parity_q;
  assign saturation_clear[1] = frame_done && staged_parity_q;

  // OUTPUT REGISTER
  function automatic logic [IndexW-1:0] natural_bin(pos_t pos, log2_t size_log2);
    pos_t reversed;
    for (int unsigned bit_index = 0; bit_index < FrameW; bit_index++) begin
      reversed[FrameW-1-bit_index] = pos[bit_index];
    end
    return IndexW'(reversed >> (FrameW - 32'(size_log2)));
  endfunction

  out_t out_next;

  always_comb begin
    out_next = '0;
    out_next.first = staged_first_q;
    out_next.last = staged_last_q;
    out_next.index = natural_bin(staged_pos_q, mode_q.size_log2);
    out_next.re = mode_q.inverse ? staged_im_q : staged_re_q;
    out_next.im = mode_q.inverse ? staged_re_q : staged_im_q;
    out_next.exponent = svr_pkg::FftExpW'(out_exponent_q);
    out_next.saturations = frame_done ?
        add_saturating(saturation_q[staged_parity_q], clip_count_q[staged_parity_q]) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o <= staged_valid_q;
      out_o       <= out_next;
    end
  end

  // PARAMETER CHECKS
  if (Log2Max < Log2Min || Log2Max > CircleW) begin : g_bad_size
    $error("svr_fft supports 2^%0d to 2^%0d points", Log2Min, CircleW);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic size_legal;
  assign size_legal = clamp_size(in_i.log2_size) == in_i.log2_size;

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i && !in_ready_o |=> in_valid_i)
  else $error("input withdrawn before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i && !in_ready_o |=> $stable(in_i))
  else $error("input changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) in_active_q |-> in_valid_i)
  else $error("gap inside an input frame");

  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> !in_active_q && !in_ready_o)
  else $error("input taken while a first sample is held");

  assert property (@(posedge clk) disable iff (!rst_n) release_held |=> in_ready_o)
  else $error("held sample released without taking the next one");

  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_i.first == !in_active_q)
  else $error("first flag does not match the frame boundary");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i && in_i.first |-> size_legal)
  else $error("frame size outside the build's range");

  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> in_flight_q != '0)
  else $error("output frame without an input frame");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> in_flight_q != '1)
  else $error("too many frames in flight");

  assert property (@(posedge clk) disable iff (!rst_n) !idle |=> $stable(mode_q))
  else $error("mode changed while frames were in flight");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && !out_o.last |=> out_valid_o)
  else $error("gap inside an output frame");

  assert property (@(posedge clk) disable iff (!rst_n) chain_first[0] |-> !out_active_q)
  else $error("output frame started before the previous one ended");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
