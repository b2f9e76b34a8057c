// Search sequencer: capture, replica, signal blocks, sweep, revisit, handoff and record.
module svr_acq_ctrl
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type cap_req_t = svr_cap_req_t,
    parameter type cap_rsp_t = svr_cap_rsp_t,
    parameter type play_req_t = svr_play_req_t,
    parameter type search_t = acq_search_t,
    parameter type geom_t = acq_geom_t,
    parameter type tag_t = acq_tag_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    search_valid_i,
    output logic    search_ready_o,
    input  search_t search_next_i,
    output search_t search_o,
    output geom_t   geom_o,
    output logic    busy_o,

    output logic                   cap_valid_o,
    input  logic                   cap_ready_i,
    output cap_req_t               cap_o,
    input  logic                   cap_done_i,
    input  cap_rsp_t               cap_i,
    output logic     [SampleW-1:0] t_cap_o,
    output logic     [       15:0] t_cap_frac_o,

    output logic      play_valid_o,
    input  logic      play_ready_i,
    output play_req_t play_o,
    output logic      play_start_o,  // to the intake, with the header below
    output tag_t      play_tag_o,
    input  logic      play_done_i,

    output logic replica_start_o,
    input  logic replica_done_i,
    input  logic replica_too_long_i,

    output logic      feed_valid_o,
    output acq_feed_e feed_o,
    input  logic      feed_busy_i,
    input  logic      results_idle_i,

    output logic            clear_o,
    input  logic [LagW-1:0] best_lag_i,
    input  logic            best_pass_i,

    output logic interp_start_o,
    input  logic interp_done_i,
    output logic verdict_start_o,
    input  logic verdict_done_i,
    input  logic ratio_pass_i,
    input  logic clean_i,

    output logic handoff_start_o,
    output logic handoff_attempt_o,
    input  logic handoff_done_i,

    output logic record_start_o,
    input  logic record_done_i,
    output logic too_long_o
);

  localparam int unsigned Log2Max = Cfg.FftLog2Max;

  typedef enum logic [4:0] {
    CtlIdle,
    CtlSetup,
    CtlReplica,
    CtlReplicaFeed,
    CtlPlay,
    CtlPlayWait,
    CtlSpectra,
    CtlSweep,
    CtlRecompute,
    CtlAlign,
    CtlAlignWait,
    CtlAlignStore,
    CtlFive,
    CtlInterp,
    CtlVerdict,
    CtlHandoff,
    CtlAbort,
    CtlRecord,
    CtlRecordWait
  } ctl_state_e;

  ctl_state_e               state_q;
  logic                     alive_q;
  search_t                  search_q;
  geom_t                    geom_q;
  logic                     cap_pending_q;
  logic                     cap_seen_q;
  logic       [  NcohW-1:0] block_q;
  logic                     pass_q;
  logic                     other_q;  // the aligned block of the other pass is playing
  logic                     job_q;  // a feed job or a verdict was started in this state
  logic                     too_long_q;

  // GEOMETRY
  geom_t                    geom;
  logic       [        3:0] block_log2;
  logic       [        3:0] code_log2;
  logic       [CapIndexW:0] blocks_words;
  logic       [CapIndexW:0] period_words;
  logic       [        6:0] spectra;

  assign block_log2   = 4'(FftLog2Min) + 4'(search_q.coh_log2) + 4'(search_q.rate);
  assign code_log2    = 4'(FftLog2Min) + 4'(search_q.code_log2) + 4'(search_q.rate);
  assign blocks_words = (CapIndexW + 1)'(search_q.ncoh) << block_log2;
  assign period_words = ((CapIndexW + 1)'(1) << block_log2) + ((CapIndexW + 1)'(1) << code_log2);
  assign spectra      = 7'(search_q.ncoh) << search_q.half;

  always_comb begin
    geom            = '0;
    geom.block_log2 = block_log2;
    geom.code_log2  = code_log2;
    geom.fold_log2  = 2'(search_q.coh_log2 - search_q.code_log2);
    unique case (search_q.ncoh)
      4'd1:       geom.power_shift = 2'd0;
      4'd2:       geom.power_shift = 2'd1;
      4'd3, 4'd4: geom.power_shift = 2'd2;
      default:    geom.power_shift = 2'd3;
    endcase
    geom.cap_count    = CapIndexW'((blocks_words > period_words) ? blocks_words : period_words);
    geom.half_inc     = 32'(1) << (5'd31 - 5'(block_log2));
    geom.aligned_base = SpecAddrW'((32'(spectra) << block_log2) & ((1 << (Log2Max + 1)) - 1));
    geom.other_base   = SpecAddrW'(((32'(spectra) + 32'd1) << block_log2) & ((1 << (Log2Max + 1)) - 1));
  end

  // SEQUENCE
  ctl_state_e state_d;
  logic       take;
  logic       last_block;
  logic       last_pass;
  logic       started;

  assign search_ready_o = state_q == CtlIdle && alive_q;
  assign take           = search_ready_o && search_valid_i;
  assign last_block     = block_q == search_q.ncoh - 1'b1;
  assign last_pass      = pass_q == search_q.half;
  assign started        = feed_valid_o || interp_start_o || verdict_start_o || handoff_start_o;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CtlIdle:        if (take) state_d = CtlSetup;
      CtlSetup:       state_d = CtlReplica;
      CtlReplica: begin
        if (replica_done_i) begin
          state_d = replica_too_long_i ? CtlAbort : CtlReplicaFeed;
        end
      end
      CtlReplicaFeed: if (job_q && !feed_busy_i && cap_seen_q) state_d = CtlPlay;
      CtlPlay:        if (play_ready_i) state_d = CtlPlayWait;
      CtlPlayWait: begin
        if (play_done_i) begin
          state_d = (last_block && last_pass) ? CtlSpectra : CtlPlay;
        end
      end
      CtlSpectra:     if (results_idle_i) state_d = CtlSweep;
      CtlSweep: begin
        if (job_q && !feed_busy_i && results_idle_i) begin
          state_d = (search_q.ncoh == NcohW'(1)) ? CtlAlign : CtlRecompute;
        end
      end
      CtlRecompute:   if (job_q && !feed_busy_i) state_d = CtlAlign;
      CtlAlign:       if (play_ready_i) state_d = CtlAlignWait;
      CtlAlignWait:   if (play_done_i) state_d = other_q ? CtlAlignStore : CtlAlign;
      CtlAlignStore:  if (results_idle_i) state_d = CtlFive;
      CtlFive:        if (job_q && !feed_busy_i && results_idle_i) state_d = CtlInterp;
      CtlInterp:      if (interp_done_i) state_d = CtlVerdict;
      CtlVerdict:     if (verdict_done_i) state_d = CtlHandoff;
      CtlHandoff:     if (handoff_done_i) state_d = CtlRecord;
      CtlAbort:       if (cap_seen_q) state_d = CtlRecord;
      CtlRecord:      state_d = CtlRecordWait;
      CtlRecordWait:  if (record_done_i) state_d = CtlIdle;
      default:        state_d = CtlIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= CtlIdle;
      alive_q       <= 1'b0;
      search_q      <= '0;
      geom_q        <= '0;
      cap_pending_q <= 1'b0;
      cap_seen_q    <= 1'b0;
      t_cap_o       <= '0;
      t_cap_frac_o  <= '0;
      block_q       <= '0;
      pass_q        <= 1'b0;
      other_q       <= 1'b0;
      job_q         <= 1'b0;
      too_long_q    <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      state_q <= state_d;
      job_q   <= (state_d != state_q) ? 1'b0 : job_q || started;
      if (cap_valid_o && cap_ready_i) begin
        cap_pending_q <= 1'b0;
      end
      if (cap_done_i) begin
        cap_seen_q   <= 1'b1;
        t_cap_o      <= cap_i.t_cap;
        t_cap_frac_o <= cap_i.t_cap_frac;
      end
      if (take) begin
        search_q <= search_next_i;
      end
      if (state_q == CtlSetup) begin
        geom_q        <= geom;
        cap_pending_q <= 1'b1;
        cap_seen_q    <= 1'b0;
        too_long_q    <= 1'b0;
        block_q       <= '0;
        pass_q        <= 1'b0;
        other_q       <= 1'b0;
      end
      if (state_q == CtlReplica && replica_done_i) begin
        too_long_q <= replica_too_long_i;
      end
      if (state_q == CtlAlignWait && play_done_i) begin
        other_q <= 1'b1;
      end
      if (state_q == CtlPlayWait && play_done_i) begin
        block_q <= last_block ? '0 : block_q + 1'b1;
        if (last_block) begin
          pass_q <= 1'b1;
        end
      end
    end
  end

  // STARTS
  assign clear_o = state_q == CtlSetup;
  assign replica_start_o = state_q == CtlSetup;
  assign feed_valid_o    = !job_q && !feed_busy_i
      && (state_q == CtlReplicaFeed || state_q == CtlSweep || state_q == CtlRecompute
          || state_q == CtlFive);
  assign interp_start_o = !job_q && state_q == CtlInterp;
  assign verdict_start_o = !job_q && state_q == CtlVerdict;
  assign handoff_start_o = !job_q && state_q == CtlHandoff;
  assign record_start_o = state_q == CtlRecord;

  always_comb begin
    unique case (state_q)
      CtlReplicaFeed: feed_o = FeedReplica;
      CtlRecompute:   feed_o = FeedRecompute;
      CtlFive:        feed_o = FeedFive;
      default:        feed_o = FeedSweep;
    endcase
  end

  assign handoff_attempt_o = search_q.handoff && ratio_pass_i
      && (clean_i || !search_q.require_clean);

  // CAPTURE AND PLAYBACK
  assign cap_valid_o = alive_q && cap_pending_q;
  always_comb begin
    cap_o       = '0;
    cap_o.band  = search_q.band;
    cap_o.rate  = search_q.rate;
    cap_o.ratio = CapRatio[search_q.rate];
    cap_o.count = geom_q.cap_count;
  end

  // The intake takes the tag with the first beat, which may come after the
  // request has left this state, so the tag holds until the play is done.
  logic aligned;
  logic aligned_play;

  assign aligned      = state_q == CtlAlign;
  assign aligned_play = state_q inside {CtlAlign, CtlAlignWait};
  assign play_valid_o = alive_q && (state_q == CtlPlay || aligned);
  assign play_start_o = play_valid_o && play_ready_i;

  always_comb begin
    play_o            = '0;
    play_o.count      = CapIndexW'(1) << geom_q.block_log2;
    play_o.start      = CapIndexW'(block_q) << geom_q.block_log2;
    play_o.offset_inc = pass_q ? geom_q.half_inc : '0;
    if (aligned) begin
      play_o.start      = CapIndexW'(best_lag_i);
      play_o.offset_inc = (best_pass_i ^ other_q) ? geom_q.half_inc : '0;
    end
  end

  always_comb begin
    play_tag_o = '0;
    play_tag_o.kind = aligned_play ? FrameAligned : FrameSignal;
    if (aligned_play) begin
      play_tag_o.base = other_q ? geom_q.other_base : geom_q.aligned_base;
    end else begin
      play_tag_o.base = SpecAddrW'(((pass_q ? 32'(search_q.ncoh) : 32'd0) + 32'(block_q))
          << geom_q.block_log2);
    end
    play_tag_o.first_block = 1'b1;
    play_tag_o.last_block = 1'b1;
  end

  assign search_o   = search_q;
  assign geom_o     = geom_q;
  assign busy_o     = state_q != CtlIdle;
  assign too_long_o = too_long_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid_o && !cap_ready_i |=> cap_valid_o && $stable(
      cap_o
  ))
  else $error("capture request withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n)
      play_valid_o && !play_ready_i |=> play_valid_o && $stable(
      play_o
  ))
  else $error("playback request withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) cap_done_i |-> !cap_seen_q)
  else $error("capture reported twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      play_valid_o |-> 32'(play_o.start) + 32'(play_o.count) <= 32'(geom_q.cap_count))
  else $error("playback beyond the captured samples");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
