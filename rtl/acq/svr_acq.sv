// Search engine: FFT correlation over code phase and Doppler, revisit, record and handoff.
module svr_acq
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type time_t = svr_time_t,
    parameter type reg_req_t = svr_reg_req_t,
    parameter type reg_rsp_t = svr_reg_rsp_t,
    parameter type cap_req_t = svr_cap_req_t,
    parameter type cap_rsp_t = svr_cap_rsp_t,
    parameter type play_req_t = svr_play_req_t,
    parameter type play_beat_t = svr_play_beat_t,
    parameter type fft_in_t = svr_fft_in_t,
    parameter type fft_out_t = svr_fft_out_t,
    parameter type rep_req_t = svr_replica_req_t,
    parameter type rep_rsp_t = svr_replica_rsp_t,
    parameter type start_req_t = svr_start_req_t,
    parameter type start_rsp_t = svr_start_rsp_t,
    parameter type rec_beat_t = svr_rec_beat_t
) (
    input logic  clk,
    input logic  rst_n,
    input time_t time_i,

    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o,

    output logic     cap_valid_o,
    input  logic     cap_ready_i,
    output cap_req_t cap_o,
    input  logic     cap_done_i,
    input  cap_rsp_t cap_i,

    output logic       play_valid_o,
    input  logic       play_ready_i,
    output play_req_t  play_o,
    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  play_beat_t beat_i,

    output logic    fft_valid_o,
    input  logic    fft_ready_i,
    output fft_in_t fft_o,
    input  logic    fft_valid_i,
    input  fft_out_t fft_i,

    output logic     rep_req_valid_o,
    input  logic     rep_req_ready_i,
    output rep_req_t rep_req_o,
    input  logic     rep_valid_i,
    output logic     rep_ready_o,
    input  rep_rsp_t rep_i,

    output logic       start_valid_o,
    input  logic       start_ready_i,
    output start_req_t start_o,
    input  logic       start_rsp_valid_i,
    input  start_rsp_t start_rsp_i,

    output logic      rec_valid_o,
    input  logic      rec_ready_i,
    output rec_beat_t rec_beat_o,

    output logic done_o,
    output logic refused_o
);

  localparam int unsigned Log2Max = Cfg.FftLog2Max;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);
  localparam int unsigned MacroDepth = 4096;  // deepest 16-bit SRAM macro

  // QUEUE AND REGISTERS
  logic        queue_valid;
  logic        queue_ready;
  acq_search_t queue_head;
  logic        busy;
  logic        record_done;

  svr_acq_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .search_t (acq_search_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_ready_i(reg_rsp_ready_i),
      .reg_rsp_o      (reg_rsp_o),
      .search_valid_o (queue_valid),
      .search_ready_i (queue_ready),
      .search_o       (queue_head),
      .busy_i         (busy),
      .record_done_i  (record_done),
      .refused_o      (refused_o)
  );

  // SEQUENCER
  acq_search_t               search;
  acq_geom_t                 geom;
  logic        [SampleW-1:0] t_cap;
  logic        [       15:0] t_cap_frac;
  logic                      play_start;
  acq_tag_t                  play_tag;
  logic                      play_first;
  logic                      play_done;
  logic                      replica_start;
  logic                      replica_done;
  logic                      too_long_now;
  logic                      feed_valid;
  acq_feed_e                 feed_job;
  logic                      feed_busy;
  logic                      results_idle;
  logic                      clear;
  logic                      interp_start;
  logic                      interp_done;
  logic        [        2:0] row;
  logic                      verdict_start;
  logic                      verdict_done;
  logic                      ratio_pass;
  logic                      clean;
  logic                      handoff_start;
  logic                      handoff_attempt;
  logic                      handoff_done;
  logic                      record_start;
  logic                      too_long;

  logic                      best_valid;
  logic        [ ValueW-1:0] best_value;
  logic        [   LagW-1:0] best_lag;
  logic signed [  DoppW-1:0] best_dopp;
  logic                      best_pass;

  svr_acq_ctrl #(
      .Cfg       (Cfg),
      .cap_req_t (cap_req_t),
      .cap_rsp_t (cap_rsp_t),
      .play_req_t(play_req_t),
      .search_t  (acq_search_t),
      .geom_t    (acq_geom_t),
      .tag_t     (acq_tag_t)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .search_valid_i    (queue_valid),
      .search_ready_o    (queue_ready),
      .search_next_i     (queue_head),
      .search_o          (search),
      .geom_o            (geom),
      .busy_o            (busy),
      .cap_valid_o       (cap_valid_o),
      .cap_ready_i       (cap_ready_i),
      .cap_o             (cap_o),
      .cap_done_i        (cap_done_i),
      .cap_i             (cap_i),
      .t_cap_o           (t_cap),
      .t_cap_frac_o      (t_cap_frac),
      .play_valid_o      (play_valid_o),
      .play_ready_i      (play_ready_i),
      .play_o            (play_o),
      .play_start_o      (play_start),
      .play_tag_o        (play_tag),
      .play_done_i       (play_done),
      .replica_start_o   (replica_start),
      .replica_done_i    (replica_done),
      .replica_too_long_i(too_long_now),
      .feed_valid_o      (feed_valid),
      .feed_o            (feed_job),
      .feed_busy_i       (feed_busy),
      .results_idle_i    (results_idle),
      .clear_o           (clear),
      .best_lag_i        (best_lag),
      .best_pass_i       (best_pass),
      .interp_start_o    (interp_start),
      .interp_done_i     (interp_done),
      .verdict_start_o   (verdict_start),
      .verdict_done_i    (verdict_done),
      .ratio_pass_i      (ratio_pass),
      .clean_i           (clean),
      .handoff_start_o   (handoff_start),
      .handoff_attempt_o (handoff_attempt),
      .handoff_done_i    (handoff_done),
      .record_start_o    (record_start),
      .record_done_i     (record_done),
      .too_long_o        (too_long)
  );

  // SPECTRUM RAMS
  // Chip words, signal spectra and the aligned block share the signal RAM.
  // The sequencer never lets two of its users meet in one clock.
  logic                 chip_wr;
  logic [         15:0] chip_data;
  logic                 spec_wr;
  logic [         15:0] spec_data;
  logic                 sig_rd;
  logic [         15:0] sig_rdata;
  logic                 rep_wr;
  logic [         15:0] rep_wr_data;
  logic                 rep_rd;
  logic [         15:0] rep_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // address bits above a smaller build's RAMs stay zero
  logic [SpecAddrW-1:0] chip_addr;
  logic [SpecAddrW-1:0] spec_addr;
  logic [SpecAddrW-1:0] sig_rd_addr;
  logic [     LagW-1:0] rep_wr_addr;
  logic [     LagW-1:0] rep_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                 sig_we;
  logic [    Log2Max:0] sig_addr;
  logic [         15:0] sig_wdata;

  assign sig_we = chip_wr || spec_wr;
  assign sig_addr  = chip_wr ? (Log2Max + 1)'(chip_addr) : spec_wr ? (Log2Max + 1)'(spec_addr)
      : (Log2Max + 1)'(sig_rd_addr);
  assign sig_wdata = chip_wr ? chip_data : spec_data;

  svr_acq_ram #(
      .Depth    (1 << (Log2Max + 1)),
      .Width    (16),
      .BankDepth(MacroDepth)
  ) u_signal_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (sig_we || sig_rd),
      .we_i   (sig_we),
      .addr_i (sig_addr),
      .wdata_i(sig_wdata),
      .rdata_o(sig_rdata)
  );

  svr_acq_ram #(
      .Depth    (1 << Log2Max),
      .Width    (16),
      .BankDepth(MacroDepth)
  ) u_replica_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (rep_wr || rep_rd),
      .we_i   (rep_wr),
      .addr_i (rep_wr ? Log2Max'(rep_wr_addr) : Log2Max'(rep_rd_addr)),
      .wdata_i(rep_wr_data),
      .rdata_o(rep_rdata)
  );

  // REPLICA CHIPS
  logic [CodeLenW-1:0] code_length;
  logic [    LagW-1:0] side;

  svr_acq_replica #(
      .rep_req_t(rep_req_t),
      .rep_rsp_t(rep_rsp_t)
  ) u_replica (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (replica_start),
      .slot_i         (search.slot),
      .comp_i         (search.comp),
      .code_log2_i    (geom.code_log2),
      .rep_req_valid_o(rep_req_valid_o),
      .rep_req_ready_i(rep_req_ready_i),
      .rep_req_o      (rep_req_o),
      .rep_valid_i    (rep_valid_i),
      .rep_ready_o    (rep_ready_o),
      .rep_i          (rep_i),
      .wr_req_o       (chip_wr),
      .wr_addr_o      (chip_addr),
      .wr_data_o      (chip_data),
      .done_o         (replica_done),
      .length_o       (code_length),
      .side_o         (side),
      .too_long_o     (too_long_now)
  );

  // FEED AND TRANSFORM INPUT
  logic                  feed_smp_valid;
  fft_in_t               feed_smp;
  logic                  feed_tag_valid;
  acq_tag_t              feed_tag;
  logic     [LevelW-1:0] fifo_level;
  logic                  gap;

  svr_acq_feed #(
      .fft_in_t(fft_in_t),
      .search_t(acq_search_t),
      .geom_t  (acq_geom_t),
      .tag_t   (acq_tag_t),
      .Depth   (FifoDepth)
  ) u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid_i  (feed_valid),
      .job_i        (feed_job),
      .busy_o       (feed_busy),
      .search_i     (search),
      .geom_i       (geom),
      .peak_dopp_i  (best_dopp),
      .peak_pass_i  (best_pass),
      .code_length_i(code_length),
      .level_i      (fifo_level),
      .smp_valid_o  (feed_smp_valid),
      .smp_o        (feed_smp),
      .tag_valid_o  (feed_tag_valid),
      .tag_o        (feed_tag),
      .sig_req_o    (sig_rd),
      .sig_addr_o   (sig_rd_addr),
      .sig_rdata_i  (sig_rdata),
      .rep_req_o    (rep_rd),
      .rep_addr_o   (rep_rd_addr),
      .rep_rdata_i  (rep_rdata)
  );

  svr_acq_input #(
      .fft_in_t(fft_in_t),
      .beat_t  (play_beat_t),
      .Depth   (FifoDepth)
  ) u_input (
      .clk         (clk),
      .rst_n       (rst_n),
      .smp_valid_i (feed_smp_valid),
      .smp_i       (feed_smp),
      .level_o     (fifo_level),
      .play_start_i(play_start),
      .play_log2_i (geom.block_log2),
      .play_mask_i (search.sig_mask),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .play_first_o(play_first),
      .play_done_o (play_done),
      .fft_valid_o (fft_valid_o),
      .fft_ready_i (fft_ready_i),
      .fft_o       (fft_o),
      .gap_o       (gap)
  );

  // RESULTS
  logic                  tag_valid;
  acq_tag_t              tag;
  logic                  val_valid;
  logic                  val_first;
  logic                  val_last;
  logic     [ValueW-1:0] val;
  logic     [  LagW-1:0] val_lag;
  acq_tag_t              val_tag;
  logic                  sig_sat;
  logic                  row_sat;
  logic                  rep_sat;
  logic                  clip;
  logic                  ncoh_idle;
  logic                  peak_idle;

  assign tag_valid    = feed_tag_valid || play_first;
  assign results_idle = ncoh_idle && peak_idle;
  assign tag          = feed_tag_valid ? feed_tag : play_tag;

  svr_acq_ncoh #(
      .Cfg      (Cfg),
      .fft_out_t(fft_out_t),
      .search_t (acq_search_t),
      .geom_t   (acq_geom_t),
      .tag_t    (acq_tag_t)
  ) u_ncoh (
      .clk          (clk),
      .rst_n        (rst_n),
      .search_i     (search),
      .geom_i       (geom),
      .tag_valid_i  (tag_valid),
      .tag_i        (tag),
      .fft_valid_i  (fft_valid_i),
      .fft_i        (fft_i),
      .sig_wr_req_o (spec_wr),
      .sig_wr_addr_o(spec_addr),
      .sig_wr_data_o(spec_data),
      .rep_wr_req_o (rep_wr),
      .rep_wr_addr_o(rep_wr_addr),
      .rep_wr_data_o(rep_wr_data),
      .val_valid_o  (val_valid),
      .val_first_o  (val_first),
      .val_last_o   (val_last),
      .val_o        (val),
      .val_lag_o    (val_lag),
      .val_tag_o    (val_tag),
      .sig_sat_o    (sig_sat),
      .row_sat_o    (row_sat),
      .rep_sat_o    (rep_sat),
      .clip_o       (clip),
      .idle_o       (ncoh_idle)
  );

  // PEAK, STATISTICS AND DOPPLER
  logic        [ValueW-1:0] five_peak[5];
  acq_stats_t               stats;
  logic signed [ FreqW-1:0] freq;

  svr_acq_peak #(
      .search_t(acq_search_t),
      .geom_t  (acq_geom_t),
      .tag_t   (acq_tag_t),
      .stats_t (acq_stats_t)
  ) u_peak (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_i        (clear),
      .search_i       (search),
      .geom_i         (geom),
      .side_i         (side),
      .val_valid_i    (val_valid),
      .val_first_i    (val_first),
      .val_last_i     (val_last),
      .val_i          (val),
      .val_lag_i      (val_lag),
      .val_tag_i      (val_tag),
      .best_valid_o   (best_valid),
      .best_value_o   (best_value),
      .best_lag_o     (best_lag),
      .best_dopp_o    (best_dopp),
      .best_pass_o    (best_pass),
      .five_peak_o    (five_peak),
      .verdict_start_i(verdict_start),
      .verdict_row_i  (row),
      .verdict_done_o (verdict_done),
      .verdict_stats_o(stats),
      .ratio_pass_o   (ratio_pass),
      .clean_o        (clean),
      .idle_o         (peak_idle)
  );

  svr_acq_interp u_interp (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (interp_start),
      .five_i     (five_peak),
      .peak_dopp_i(best_dopp),
      .peak_pass_i(best_pass),
      .done_o     (interp_done),
      .row_o      (row),
      .freq_o     (freq)
  );

  // HANDOFF
  logic                         accepted;
  logic                         late;
  logic        [    RetryW-1:0] retries;
  logic        [      GenW-1:0] gen;
  logic        [   SampleW-1:0] start_sample;
  logic        [     ChipW-1:0] start_chip;
  logic        [ CodeFracW-1:0] start_frac;
  logic        [CarrPhaseW-1:0] carr_inc;
  logic        [ CodeFracW-1:0] code_inc;
  logic signed [    LagFracW:0] lag_frac;

  svr_acq_handoff #(
      .time_t     (time_t),
      .start_req_t(start_req_t),
      .start_rsp_t(start_rsp_t),
      .search_t   (acq_search_t),
      .geom_t     (acq_geom_t)
  ) u_handoff (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_i),
      .start_i          (handoff_start),
      .attempt_i        (handoff_attempt),
      .search_i         (search),
      .geom_i           (geom),
      .freq_i           (freq),
      .lag_i            (best_lag),
      .peak_i           (stats.peak),
      .below_i          (stats.below),
      .above_i          (stats.above),
      .length_i         (code_length),
      .t_cap_i          (t_cap),
      .t_cap_frac_i     (t_cap_frac),
      .start_valid_o    (start_valid_o),
      .start_ready_i    (start_ready_i),
      .start_o          (start_o),
      .start_rsp_valid_i(start_rsp_valid_i),
      .start_rsp_i      (start_rsp_i),
      .done_o           (handoff_done),
      .accepted_o       (accepted),
      .late_o           (late),
      .retries_o        (retries),
      .gen_o            (gen),
      .start_sample_o   (start_sample),
      .start_chip_o     (start_chip),
      .start_frac_o     (start_frac),
      .carr_inc_o       (carr_inc),
      .code_inc_o       (code_inc),
      .lag_frac_o       (lag_frac)
  );

  // FLAGS
  // Sticky for the search, cleared when the next one is set up.
  acq_flags_t flags_q;
  acq_flags_t flags;
  logic       attempted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q     <= '0;
      attempted_q <= 1'b0;
    end else if (clear) begin
      flags_q     <= '0;
      attempted_q <= 1'b0;
    end else begin
      flags_q.sig_saturated <= flags_q.sig_saturated || sig_sat;
      flags_q.row_saturated <= flags_q.row_saturated || row_sat;
      flags_q.rep_saturated <= flags_q.rep_saturated || rep_sat;
      flags_q.store_clip    <= flags_q.store_clip || clip;
      flags_q.gap           <= flags_q.gap || gap;
      if (handoff_start) begin
        attempted_q <= handoff_attempt;
      end
    end
  end

  always_comb begin
    flags            = flags_q;
    flags.too_long   = too_long;
    flags.ratio_pass = ratio_pass && !too_long;
    flags.clean      = clean && !too_long;
    flags.attempted  = attempted_q && !too_long;
    flags.accepted   = accepted && attempted_q && !too_long;
    flags.late       = late && attempted_q && !too_long;
  end

  // RECORD
  // An abandoned search reports its flags, tag and capture time only.
  acq_stats_t record_stats;
  logic       keep;

  assign keep         = !too_long;
  assign record_stats = keep ? stats : '0;

  svr_acq_record #(
      .beat_t (rec_beat_t),
      .stats_t(acq_stats_t)
  ) u_record (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (record_start),
      .tag_i         (search.tag),
      .gen_i         ((keep && accepted && attempted_q) ? gen : '0),
      .flags_i       (flags),
      .best_value_i  (keep ? best_value : '0),
      .best_pass_i   (keep && best_pass),
      .row_i         (keep ? row : '0),
      .retries_i     ((keep && attempted_q) ? retries : '0),
      .best_lag_i    (keep ? best_lag : '0),
      .lag_frac_i    (keep ? lag_frac : '0),
      .best_dopp_i   (keep ? best_dopp : '0),
      .stats_i       (record_stats),
      .code_log2_i   (geom.code_log2),
      .side_i        (keep ? side[7:0] : '0),
      .freq_i        (keep ? freq : '0),
      .start_sample_i(keep ? start_sample : '0),
      .start_chip_i  (keep ? start_chip : '0),
      .start_frac_i  (keep ? start_frac : '0),
      .carr_inc_i    (keep ? carr_inc : '0),
      .code_inc_i    (keep ? code_inc : '0),
      .t_cap_i       (t_cap[31:0]),
      .rec_valid_o   (rec_valid_o),
      .rec_ready_i   (rec_ready_i),
      .rec_beat_o    (rec_beat_o),
      .done_o        (record_done)
  );

  assign done_o = record_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({chip_wr, spec_wr, sig_rd}))
  else $error("signal RAM users met in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_wr && rep_rd))
  else $error("replica RAM written and read in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) !(feed_tag_valid && play_first))
  else $error("two frame tags in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) verdict_start |-> best_valid)
  else $error("revisit without a sweep peak");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
