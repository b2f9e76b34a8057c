// Formal harness of svr_corr at one engine with free commands, updates and code words.
module svr_corr_formal
  import svr_pkg::*;
(
    input logic clk,

    // FREE ENVIRONMENT
    input logic                      cmd_in,
    input svr_chcmd_t                cmd_data_in,
    input logic         [SampleW-1:0] lead_in,
    input logic                      upd_in,
    input svr_upd_req_t              upd_data_in,
    input svr_smp_t                  smp_in,
    input logic                      req_take_in,
    input logic                      word_in,
    input logic                      word_pick_in,
    input logic         [CodeWordW-1:0] word_chips_in,
    input logic                      armed_in,
    input svr_code_armed_t           armed_data_in,
    input logic                      tic_in,
    input logic                      dump_rd_in,
    input logic         [       1:0] dump_rd_channel_in,
    input logic                      snap_rd_in,
    input logic         [       1:0] snap_rd_channel_in
);

  localparam svr_cfg_t Cfg = SvrCfgSmall;
  localparam int unsigned Slots = SlotsPerSample;
  localparam int unsigned LengthW = ChipW + 1;
  localparam int unsigned PhaseW = ChipW + CodeFracW + 1;  // chips and fraction, one spare bit
  localparam int unsigned GuardW = 8;
  localparam int unsigned MinLead = 65;  // samples, StartLead plus the clocks a command may wait
  localparam int unsigned Outstanding = 2;  // requests the word server holds
  localparam logic [1:0] ModeWait = 2'd1;
  localparam logic [1:0] ModeDry = 2'd2;
  localparam logic [1:0] ModeTrack = 2'd3;

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // TIMEBASE
  // The sample count starts anywhere, the slot at 0 as after a reset.
  logic [SlotW-1:0]   slot_q;
  logic [SampleW-1:0] sample_q;
  svr_time_t          now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= '0;
    else slot_q <= (slot_q == SlotW'(Slots - 1)) ? '0 : slot_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (slot_q == SlotW'(Slots - 1)) sample_q <= sample_q + 1'b1;
  end

  assign now.sample = sample_q;
  assign now.slot   = slot_q;
  assign now.tic    = tic_in;

  // DUT PORTS
  svr_smp_t                      smp          [Cfg.Bands];
  logic                          cmd_valid;
  logic                          cmd_ready;
  svr_chcmd_t                    cmd;
  logic                          upd_valid;
  logic                          upd_ready;
  svr_upd_req_t                  upd;
  logic                          upd_rsp_valid;
  svr_upd_rsp_t                  upd_rsp;
  svr_eng_event_t                engine_event [Cfg.Engines];
  logic          [Cfg.Engines-1:0] word_req_valid;
  logic          [Cfg.Engines-1:0] word_req_ready;
  svr_word_tag_t                 word_req     [Cfg.Engines];
  logic          [Cfg.Engines-1:0] word_valid;
  svr_word_t                     word         [Cfg.Engines];
  logic          [Cfg.Engines-1:0] word_credit;
  logic          [Cfg.Engines-1:0] armed_valid;
  svr_code_armed_t               armed        [Cfg.Engines];
  svr_dump_t                     dump_rd_data;
  svr_snapshot_t                 snap_rd_data;
  logic                          overrun;
  logic                          saturation;
  logic                          window_miss;
  logic          [         15:0] window_misses;

  assign smp[0] = smp_in;

  svr_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (now),
      .smp_i            (smp),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .upd_valid_i      (upd_valid),
      .upd_ready_o      (upd_ready),
      .upd_i            (upd),
      .upd_rsp_valid_o  (upd_rsp_valid),
      .upd_rsp_o        (upd_rsp),
      .event_o          (engine_event),
      .word_req_valid_o (word_req_valid),
      .word_req_ready_i (word_req_ready),
      .word_req_o       (word_req),
      .word_valid_i     (word_valid),
      .word_i           (word),
      .word_credit_o    (word_credit),
      .armed_valid_i    (armed_valid),
      .armed_i          (armed),
      .dump_rd_valid_i  (dump_rd_in),
      .dump_rd_channel_i(ChannelW'(dump_rd_channel_in == 2'd3 ? 2'd0 : dump_rd_channel_in)),
      .dump_rd_data_o   (dump_rd_data),
      .snap_rd_valid_i  (snap_rd_in),
      .snap_rd_channel_i(ChannelW'(snap_rd_channel_in == 2'd3 ? 2'd0 : snap_rd_channel_in)),
      .snap_rd_data_o   (snap_rd_data),
      .overrun_o        (overrun),
      .saturation_o     (saturation),
      .window_miss_o    (window_miss),
      .window_misses_o  (window_misses)
  );

  // CHANNEL STATE SEEN BY THE ENGINE
  // chan_s0 is the state of the slot's channel before the sample.
  logic [1:0]           state_mode;
  logic [GenW-1:0]      state_gen;
  logic                 state_armed;
  logic [6:0]           state_guard;
  logic [ChipW-1:0]     state_chip;
  logic [CodeFracW-1:0] state_frac;
  logic [CodeFracW-1:0] state_inc;
  logic [LengthW-1:0]   state_length;
  logic [ChipW-1:0]     state_start_chip;
  logic [SampleW-1:0]   state_start_sample;
  logic                 state_known;
  logic [LengthW-1:0]   state_next_length;

  assign state_mode         = u_corr.g_engine[0].u_engine.chan_s0_q.mode;
  assign state_gen          = u_corr.g_engine[0].u_engine.chan_s0_q.gen;
  assign state_armed        = u_corr.g_engine[0].u_engine.chan_s0_q.armed;
  assign state_guard        = u_corr.g_engine[0].u_engine.chan_s0_q.guard;
  assign state_chip         = u_corr.g_engine[0].u_engine.chan_s0_q.chip;
  assign state_frac         = u_corr.g_engine[0].u_engine.chan_s0_q.frac;
  assign state_inc          = u_corr.g_engine[0].u_engine.chan_s0_q.code_inc;
  assign state_length       = u_corr.g_engine[0].u_engine.chan_s0_q.length;
  assign state_start_chip   = u_corr.g_engine[0].u_engine.chan_s0_q.start_chip;
  assign state_start_sample = u_corr.g_engine[0].u_engine.chan_s0_q.start_sample;
  assign state_known        = u_corr.g_engine[0].u_engine.chan_s0_q.window.next_known;
  assign state_next_length  = u_corr.g_engine[0].u_engine.chan_s0_q.window.next_length;

  // COMMANDS AND UPDATES
  // Each is held until taken. A start leads its handshake by at least
  // StartLead samples, and no commit is armed from a start's handshake to
  // its first epoch, as svr_ctx guarantees.
  logic                cmd_hold_q;
  svr_chcmd_t          cmd_q;
  logic                upd_hold_q;
  svr_upd_req_t        upd_q;
  logic [Slots-1:0]    waiting_q;
  logic [Slots-1:0]    starting_q;  // from the handshake to the first epoch
  logic [ChipW-1:0]    start_chip_q[Slots];
  svr_chcmd_t          cmd_fresh;
  logic                cmd_allowed;

  always_comb begin
    cmd_fresh = cmd_data_in;
    cmd_fresh.channel = ChannelW'(cmd_data_in.channel[1:0] == 2'd3 ? 2'd0 : cmd_data_in.channel[1:0]);
    if (lead_in < SampleW'(MinLead) || lead_in[SampleW-1-:8] != '0) begin
      cmd_fresh.start_sample = sample_q + SampleW'(MinLead);
    end else begin
      cmd_fresh.start_sample = sample_q + lead_in;
    end
    cmd_allowed = !(cmd_fresh.op == CmdArm && starting_q[cmd_fresh.channel[1:0]]);
  end

  assign cmd       = cmd_hold_q ? cmd_q : cmd_fresh;
  assign cmd_valid = cmd_hold_q || (cmd_in && cmd_allowed && rst_n);
  assign upd       = upd_hold_q ? upd_q : upd_data_in;
  assign upd_valid = upd_hold_q || (upd_in && rst_n && upd_data_in.channel < ChannelW'(Slots));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_hold_q <= 1'b0;
      upd_hold_q <= 1'b0;
      waiting_q  <= '0;
      starting_q <= '0;
    end else begin
      cmd_hold_q <= cmd_valid && !cmd_ready;
      upd_hold_q <= upd_valid && !upd_ready;
      if (slot_q < SlotW'(Slots) && waiting_q[slot_q] && sample_q == state_start_sample) begin
        waiting_q[slot_q] <= 1'b0;
      end
      if (slot_q < SlotW'(Slots) && !waiting_q[slot_q] && state_mode == ModeTrack) begin
        starting_q[slot_q] <= 1'b0;
      end
      if (cmd_valid && cmd_ready && (cmd.op == CmdStart || cmd.op == CmdStop)) begin
        waiting_q[cmd.channel[1:0]]  <= cmd.op == CmdStart;
        starting_q[cmd.channel[1:0]] <= cmd.op == CmdStart;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!cmd_hold_q) cmd_q <= cmd;
    if (!upd_hold_q) upd_q <= upd;
    if (cmd_valid && cmd_ready && cmd.op == CmdStart) start_chip_q[cmd.channel[1:0]] <= cmd.start_chip;
  end

  // WORD SERVER
  // Requests are taken at will while the server has room, and a word is
  // returned for any request it holds, once a landing credit is held.
  logic          [Outstanding-1:0] held_q;
  svr_word_tag_t                   held_tag_q [Outstanding];
  logic          [Outstanding-1:0] held_fill;
  logic          [Outstanding-1:0] held_sent;
  logic          [            1:0] credits_q;

  always_comb begin
    held_fill = '0;
    for (int unsigned entry = 0; entry < Outstanding; entry++) begin
      if (!held_q[entry] && held_fill == '0) held_fill[entry] = 1'b1;
    end
  end

  assign word_req_ready[0] = rst_n && req_take_in && held_fill != '0;
  assign word_valid[0]     = rst_n && word_in && held_q[word_pick_in] && credits_q != '0;
  assign word[0].tag       = held_tag_q[word_pick_in];
  assign word[0].chips     = word_chips_in;
  assign held_sent         = word_valid[0] ? Outstanding'(1) << word_pick_in : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      credits_q <= 2'(LandingWords);
    end else begin
      held_q    <= (held_q & ~held_sent) |
                   (word_req_valid[0] && word_req_ready[0] ? held_fill : '0);
      credits_q <= credits_q - 2'(word_valid[0]) + 2'(word_credit[0]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < Outstanding; entry++) begin
      if (word_req_valid[0] && word_req_ready[0] && held_fill[entry]) held_tag_q[entry] <= word_req[0];
    end
  end

  // ARMED NOTICES
  // Notices come at will, and every start or arm is owed one, which is sent
  // in the clock after its handshake. A code has at least two chips, and a
  // notice of a waiting start contains its start chip.
  logic [Slots-1:0] due_q;
  logic [1:0]       due_slot;
  logic [1:0]       notice_slot;
  logic             notice_waiting;
  logic [ChipW-1:0] notice_start_chip;

  always_comb begin
    due_slot = due_q[0] ? 2'd0 : due_q[1] ? 2'd1 : 2'd2;
    notice_slot = due_q != '0 ? due_slot : armed_data_in.slot == 2'd3 ? 2'd0 : armed_data_in.slot;
    notice_waiting = waiting_q[notice_slot];
    notice_start_chip = start_chip_q[notice_slot];
    if (cmd_valid && cmd_ready && cmd.op == CmdStart && cmd.channel[1:0] == notice_slot) begin
      notice_waiting = 1'b1;
      notice_start_chip = cmd.start_chip;
    end

    armed_valid[0] = rst_n && (armed_in || due_q != '0);
    armed[0] = armed_data_in;
    armed[0].slot = notice_slot;
    if (armed_data_in.length == ChipW'(1) ||
        (notice_waiting && armed_data_in.length != '0 && armed_data_in.length <= notice_start_chip)) begin
      armed[0].length = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (cmd_valid && cmd_ready && (cmd.op == CmdStart || cmd.op == CmdArm) &&
            cmd.channel[1:0] == 2'(slot)) begin
          due_q[slot] <= 1'b1;
        end else if (armed_valid[0] && notice_slot == 2'(slot)) begin
          due_q[slot] <= 1'b0;
        end
      end
    end
  end

  // PER-SAMPLE OBSERVATION
  // The state read in the slot clock of sample n + 1 is compared with the
  // one read in the slot clock of sample n.
  logic [Slots-1:0]     seen_q;
  logic [1:0]           prev_mode_q  [Slots];
  logic [GenW-1:0]      prev_gen_q   [Slots];
  logic [ChipW-1:0]     prev_chip_q  [Slots];
  logic [CodeFracW-1:0] prev_frac_q  [Slots];
  logic [CodeFracW-1:0] prev_inc_q   [Slots];
  logic [LengthW-1:0]   prev_length_q[Slots];
  logic                 read_slot;

  assign read_slot = rst_n && slot_q < SlotW'(Slots);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= '0;
    else if (read_slot) seen_q[slot_q] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (read_slot) begin
      prev_mode_q[slot_q]   <= state_mode;
      prev_gen_q[slot_q]    <= state_gen;
      prev_chip_q[slot_q]   <= state_chip;
      prev_frac_q[slot_q]   <= state_frac;
      prev_inc_q[slot_q]    <= state_inc;
      prev_length_q[slot_q] <= state_length;
    end
  end

  // Advance of the code phase over sample n, modulo the code length of sample n
  logic [PhaseW-1:0] phase_before;
  logic [PhaseW-1:0] phase_after;
  logic [PhaseW-1:0] phase_period;
  logic [PhaseW-1:0] advance;
  logic              running_before;

  always_comb begin
    running_before = seen_q[slot_q] &&
                     (prev_mode_q[slot_q] == ModeDry || prev_mode_q[slot_q] == ModeTrack);
    phase_before = {1'b0, prev_chip_q[slot_q], prev_frac_q[slot_q]};
    phase_after  = {1'b0, state_chip, state_frac};
    phase_period = {prev_length_q[slot_q], {CodeFracW{1'b0}}};
    advance      = (phase_after >= phase_before) ? phase_after - phase_before :
                                                   phase_after + phase_period - phase_before;
  end

  // Commands and updates reach the channel two clocks after their handshake,
  // together with the event of the sample.
  logic                cmd_taken_q[2];
  svr_chcmd_t          cmd_taken_data_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_taken_q[0] <= 1'b0;
      cmd_taken_q[1] <= 1'b0;
    end else begin
      cmd_taken_q[0] <= cmd_valid && cmd_ready;
      cmd_taken_q[1] <= cmd_taken_q[0];
    end
  end

  always_ff @(posedge clk) begin
    cmd_taken_data_q[0] <= cmd;
    cmd_taken_data_q[1] <= cmd_taken_data_q[0];
  end

  // COMMIT GUARD AND GENERATION
  // What reached the channel in sample n is noted in the clock of its event
  // and settled at the read of sample n + 1, once the prompt chips that
  // sample crossed are known. They are counted from the sample after the arm.
  logic               event_seen;
  logic [1:0]         event_slot;
  logic [1:0]         cmd_slot;
  logic [Slots-1:0]   commit_q;
  logic [Slots-1:0]   arm_q;
  logic [Slots-1:0]   restart_q;
  logic [GenW-1:0]    restart_gen_q [Slots];
  logic [Slots-1:0]   armed_q;
  logic [GuardW-1:0]  chips_q       [Slots];
  logic [1:0]         chips_crossed;
  logic [GuardW-1:0]  chips_counted;
  logic               commit_now;
  logic               armed_next;
  logic [GuardW-1:0]  chips_next;

  assign event_slot = engine_event[0].slot;
  assign event_seen = rst_n && engine_event[0].valid && event_slot < SlotW'(Slots) &&
                      seen_q[event_slot] && prev_mode_q[event_slot] == ModeTrack;
  assign cmd_slot   = cmd_taken_data_q[1].channel[1:0];
  assign commit_now = read_slot && running_before && commit_q[slot_q];

  always_comb begin
    logic [PhaseW-1:0] moved;
    moved = {{(PhaseW - CodeFracW) {1'b0}}, prev_frac_q[slot_q]} + advance;
    chips_crossed = (moved[PhaseW-1:CodeFracW] > (PhaseW - CodeFracW)'(2)) ? 2'd3 :
                    moved[CodeFracW+1:CodeFracW];
    chips_counted = chips_q[slot_q];
    if (chips_q[slot_q] < GuardW'(CommitGuardChips)) begin
      chips_counted = chips_q[slot_q] + GuardW'(chips_crossed);
    end

    armed_next = armed_q[slot_q];
    chips_next = (running_before && armed_q[slot_q]) ? chips_counted : chips_q[slot_q];
    if (commit_now) armed_next = 1'b0;
    if (arm_q[slot_q]) begin
      armed_next = 1'b1;
      chips_next = '0;
    end
    if (restart_q[slot_q]) armed_next = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q  <= '0;
      arm_q     <= '0;
      restart_q <= '0;
      armed_q   <= '0;
    end else begin
      if (read_slot) begin
        commit_q[slot_q]  <= 1'b0;
        arm_q[slot_q]     <= 1'b0;
        restart_q[slot_q] <= 1'b0;
        armed_q[slot_q] <= armed_next;
        chips_q[slot_q] <= chips_next;
      end
      if (event_seen && engine_event[0].committed) commit_q[event_slot] <= 1'b1;
      if (cmd_taken_q[1]) begin
        if (cmd_taken_data_q[1].op == CmdArm) arm_q[cmd_slot] <= 1'b1;
        if (cmd_taken_data_q[1].op == CmdStart || cmd_taken_data_q[1].op == CmdStop) begin
          restart_q[cmd_slot]     <= 1'b1;
          restart_gen_q[cmd_slot] <= cmd_taken_data_q[1].gen;
        end
      end
    end
  end

  // WINDOW STATE
  logic [LandingWords-1:0] landing_valid;
  logic [Slots-1:0]        notice_valid;
  svr_code_armed_t         notice_held [Slots];
  logic                    landing_first;
  logic                    landing_ring;
  svr_word_t               landed;
  svr_chip_window_t        window_s2;
  logic                    start_s1;
  logic                    commit_s1;
  svr_chip_window_t        window_s1;

  assign landing_valid = u_corr.g_engine[0].u_engine.u_window.landing_valid_q;
  assign notice_valid  = u_corr.g_engine[0].u_engine.u_window.notice_valid_q;
  assign landing_first = u_corr.g_engine[0].u_engine.u_window.to_first_s2_q;
  assign landing_ring  = u_corr.g_engine[0].u_engine.u_window.to_ring_s2_q;
  assign landed        = u_corr.g_engine[0].u_engine.u_window.landed_s2_q;
  assign window_s2     = u_corr.g_engine[0].u_engine.chan_s2_q.window;
  assign start_s1      = u_corr.g_engine[0].u_engine.start_s1_q;
  assign commit_s1     = u_corr.g_engine[0].u_engine.commit_s1;
  assign window_s1     = u_corr.g_engine[0].u_engine.chan_s1_q.window;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_notice
    assign notice_held[slot] = u_corr.g_engine[0].u_engine.u_window.notice_q[slot];
  end

  // PROPERTIES
  logic p_phase_forward;
  logic p_slew_step;
  logic p_commit_guard;
  logic p_commit_armed;
  logic p_gen_change;
  logic p_chip_in_code;
  logic p_guard_count;
  logic p_start_state;
  logic p_landing_room;
  logic p_word_match;
  logic p_start_notice;
  logic p_commit_notice;
  logic p_credit_count;
  logic p_notice_length;
  logic p_notice_state;

  always_comb begin
    logic [PhaseW:0] step_limit;
    step_limit = (PhaseW + 1)'(prev_inc_q[slot_q]) + (PhaseW + 1)'(MaxSlewStep);

    // An increment is below one chip, so a forward advance never reaches
    // 1 1/16 chip and anything further ahead is a step backward.
    p_phase_forward = !(read_slot && running_before) ||
                      advance <= PhaseW'(64'h1_1000_0000);
    p_slew_step = !(read_slot && running_before) || (PhaseW + 1)'(advance) <= step_limit;
    p_commit_guard = !commit_now || chips_counted >= GuardW'(CommitGuardChips);
    p_commit_armed = !commit_now || armed_q[slot_q];
    p_gen_change = !(read_slot && seen_q[slot_q]) ||
                   state_gen == (restart_q[slot_q] ? restart_gen_q[slot_q] :
                                 commit_now ? prev_gen_q[slot_q] + 1'b1 : prev_gen_q[slot_q]);

    // helpers that make the induction close
    p_chip_in_code = !(read_slot && (state_mode == ModeDry || state_mode == ModeTrack)) ||
                     ((LengthW)'(state_chip) < state_length && state_length >= LengthW'(2) &&
                      state_length <= LengthW'(1 << ChipW));
    p_guard_count = !(read_slot && seen_q[slot_q]) ||
                    (state_armed == armed_next &&
                     (!state_armed || GuardW'(state_guard) ==
                      (chips_next > GuardW'(CommitGuardChips) ? GuardW'(CommitGuardChips) : chips_next)));
    p_start_state = (!(read_slot && state_mode == ModeWait) ||
                     (waiting_q[slot_q] || sample_q == state_start_sample) &&
                     state_start_chip == start_chip_q[slot_q] && !state_armed) &&
                    (!(read_slot && state_mode == ModeDry) || starting_q[slot_q] && !state_armed) &&
                    (waiting_q & ~starting_q) == '0;

    // window
    p_landing_room = !word_valid[0] || !(&landing_valid);
    p_word_match = (!landing_first ||
                    landed.tag.bank == BankPending && window_s2.next_known &&
                    landed.tag.stamp == window_s2.next_stamp && landed.tag.index < CodeWordIdxW'(2)) &&
                   (!landing_ring || landed.tag.stamp == window_s2.stamp) &&
                   (!(landing_first || landing_ring) || landed.tag.slot == u_corr.g_engine[0].u_engine.time_s2_q.slot);
    p_start_notice = !start_s1 || window_s1.next_known;
    p_commit_notice = !commit_s1 || window_s1.next_known;

    // helpers for the window
    p_credit_count = 3'(credits_q) + 3'(landing_valid[0]) + 3'(landing_valid[1]) +
                     3'(word_credit[0]) == 3'(LandingWords);
    p_notice_length = 1'b1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (notice_valid[slot] && !due_q[slot] &&
          (notice_held[slot].length == ChipW'(1) ||
           waiting_q[slot] && notice_held[slot].length != '0 &&
           notice_held[slot].length <= start_chip_q[slot])) begin
        p_notice_length = 1'b0;
      end
    end
    p_notice_state = !(read_slot && seen_q[slot_q]) ||
                     (!state_armed || state_known || notice_valid[slot_q] && state_guard == '0) &&
                     (state_mode != ModeWait || state_known || notice_valid[slot_q]) &&
                     (!state_known || state_next_length >= LengthW'(2) &&
                      state_next_length <= LengthW'(1 << ChipW) &&
                      (state_mode != ModeWait || state_next_length > LengthW'(state_start_chip)));
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_phase_forward : assert (p_phase_forward);
      a_slew_step : assert (p_slew_step);
      a_commit_guard : assert (p_commit_guard);
      a_commit_armed : assert (p_commit_armed);
      a_gen_change : assert (p_gen_change);
      a_chip_in_code : assert (p_chip_in_code);
      a_guard_count : assert (p_guard_count);
      a_start_state : assert (p_start_state);
      a_landing_room : assert (p_landing_room);
      a_word_match : assert (p_word_match);
      a_start_notice : assert (p_start_notice);
      a_commit_notice : assert (p_commit_notice);
      a_credit_count : assert (p_credit_count);
      a_notice_length : assert (p_notice_length);
      a_notice_state : assert (p_notice_state);
    end
  end
`else
  a_phase_forward : assert property (@(posedge clk) disable iff (!rst_n) p_phase_forward);
  a_slew_step : assert property (@(posedge clk) disable iff (!rst_n) p_slew_step);
  a_commit_guard : assert property (@(posedge clk) disable iff (!rst_n) p_commit_guard);
  a_commit_armed : assert property (@(posedge clk) disable iff (!rst_n) p_commit_armed);
  a_gen_change : assert property (@(posedge clk) disable iff (!rst_n) p_gen_change);
  a_chip_in_code : assert property (@(posedge clk) disable iff (!rst_n) p_chip_in_code);
  a_guard_count : assert property (@(posedge clk) disable iff (!rst_n) p_guard_count);
  a_start_state : assert property (@(posedge clk) disable iff (!rst_n) p_start_state);
  a_landing_room : assert property (@(posedge clk) disable iff (!rst_n) p_landing_room);
  a_word_match : assert property (@(posedge clk) disable iff (!rst_n) p_word_match);
  a_start_notice : assert property (@(posedge clk) disable iff (!rst_n) p_start_notice);
  a_commit_notice : assert property (@(posedge clk) disable iff (!rst_n) p_commit_notice);
  a_credit_count : assert property (@(posedge clk) disable iff (!rst_n) p_credit_count);
  a_notice_length : assert property (@(posedge clk) disable iff (!rst_n) p_notice_length);
  a_notice_state : assert property (@(posedge clk) disable iff (!rst_n) p_notice_state);
`endif

endmodule
