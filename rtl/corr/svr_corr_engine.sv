// One correlator engine, a barrel pipeline serving the channels of its three slots.
module svr_corr_engine
  import svr_pkg::*;
#(
    parameter  svr_cfg_t    Cfg          = SvrCfgDefault,
    parameter  type         smp_t        = svr_smp_t,
    parameter  type         time_t       = svr_time_t,
    parameter  type         chcmd_t      = svr_chcmd_t,
    parameter  type         upd_req_t    = svr_upd_req_t,
    parameter  type         dump_t       = svr_dump_t,
    parameter  type         snapshot_t   = svr_snapshot_t,
    parameter  type         eng_event_t  = svr_eng_event_t,
    parameter  type         word_tag_t   = svr_word_tag_t,
    parameter  type         word_t       = svr_word_t,
    parameter  type         code_armed_t = svr_code_armed_t,
    parameter  type         window_t     = svr_chip_window_t,
    localparam int unsigned Slots        = SlotsPerSample
) (
    input logic               clk,
    input logic               rst_n,
    input logic [EngineW-1:0] engine_i,  // tied at the instance

    // TIME AND SAMPLES
    input time_t time_i,            // stage 0
    input smp_t  smp_i [Cfg.Bands],

    // CODE WORDS
    output logic        word_req_valid_o,
    input  logic        word_req_ready_i,
    output word_tag_t   word_req_o,
    input  logic        word_valid_i,
    input  word_t       word_i,
    output logic        word_credit_o,
    input  logic        armed_valid_i,
    input  code_armed_t armed_i,

    // COMMANDS AND UPDATES
    input  logic     cmd_take_i,    // a command of this engine taken in this clock
    input  chcmd_t   cmd_i,
    input  logic     upd_take_i,    // an update of this engine taken in this clock
    input  upd_req_t upd_i,
    output logic     upd_written_o, // stage 2

    output eng_event_t event_o,

    // READ PORTS
    input  logic      [Slots-1:0] dump_read_i,       // a dump read of the slot in this clock
    output dump_t                 dump_read_data_o,  // a clock after the read, zero without one
    input  logic      [Slots-1:0] snap_read_i,       // a read of the ring stage holding the channel next clock
    output snapshot_t             snap_read_data_o,

    output logic overrun_o,
    output logic saturation_o,
    output logic window_miss_o
);

  localparam int unsigned LengthW = ChipW + 1;
  localparam int unsigned GuardW = $clog2(CommitGuardChips) + 1;
  localparam int unsigned NoiseW = 15;
  localparam int unsigned WipedW = 9;
  localparam int unsigned ProductW = 13;

  typedef enum logic [1:0] {
    ModeIdle,  // stopped
    ModeWait,  // start accepted, waiting for its sample
    ModeDry,   // NCOs running, correlation off until the first epoch
    ModeTrack
  } mode_e;

  typedef struct packed {
    mode_e                   mode;
    logic [GenW-1:0]         gen;
    logic                    armed;         // commit waiting for its epoch
    logic [GuardW-1:0]       guard;         // prompt chips since the arm, saturating
    logic                    new_code;      // first period of a code after a start or commit
    svr_mod_e                modulation;
    logic                    sinboc;
    logic                    band;
    logic [CarrPhaseW-1:0]   carr_inc;
    logic [CodeFracW-1:0]    code_inc;
    svr_arm_offsets_t        offsets;
    logic [CarrPhaseW-1:0]   carr_phase;
    logic [CarrCycleW-1:0]   carr_cycles;
    logic [ChipW-1:0]        chip;
    logic [CodeFracW-1:0]    frac;
    logic [LengthW-1:0]      length;
    logic signed [SlewW-1:0] remainder;
    logic signed [SlewW-1:0] pending;       // slew waiting for the next dump
    logic [NoiseW-1:0]       noise;
    svr_chan_words_t         staged;        // words of the start or commit
    logic [SampleW-1:0]      start_sample;
    logic [ChipW-1:0]        start_chip;
    logic [CodeFracW-1:0]    start_frac;
    window_t                 window;
  } chan_t;

  function automatic logic signed [SlewW-1:0] slew_add(input logic signed [SlewW-1:0] left,
                                                       input logic signed [SlewW-1:0] right);
    logic signed [SlewW:0] total;
    total = (SlewW + 1)'(left) + (SlewW + 1)'(right);
    if (total[SlewW] == total[SlewW-1]) begin
      return total[SlewW-1:0];
    end
    return total[SlewW] ? {1'b1, {(SlewW - 1) {1'b0}}} : {1'b0, {(SlewW - 1) {1'b1}}};
  endfunction

  function automatic logic [NoiseW-1:0] noise_step(input logic [NoiseW-1:0] state);
    return {state[NoiseW-2:0], state[NoiseW-1] ^ state[NoiseW-2]};
  endfunction

  // INPUT REGISTERS
  // Everything the unit routes to the engine is registered here, so no path
  // runs from the routing into the engine's logic.
  time_t              time_s1_q;
  time_t              time_s2_q;
  logic               cmd_valid_q;  // stage 1
  logic               upd_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the channel was decoded by the routing
  chcmd_t             cmd_q;
  upd_req_t           upd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [Slots-1:0] dump_read_q;
  logic   [Slots-1:0] snap_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_s1_q   <= '0;
      time_s2_q   <= '0;
      cmd_valid_q <= 1'b0;
      upd_valid_q <= 1'b0;
      dump_read_q <= '0;
      snap_read_q <= '0;
    end else begin
      time_s1_q   <= time_i;
      time_s2_q   <= time_s1_q;
      cmd_valid_q <= cmd_take_i;
      upd_valid_q <= upd_take_i;
      dump_read_q <= dump_read_i;
      snap_read_q <= snap_read_i;
    end
  end

  always_ff @(posedge clk) begin
    cmd_q <= cmd_i;
    upd_q <= upd_i;
  end

  // CHANNEL STATE
  // The state of each channel travels around a ring of three registers with
  // its channel, so every stage works on the register of the slot in flight
  // and no stage selects among the three channels.
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads its own fields of the state
  chan_t chan_s0_q;  // channel of the slot clock, before its sample
  chan_t chan_s1_q;
  chan_t chan_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  chan_t next_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_s0_q <= '0;
      chan_s1_q <= '0;
      chan_s2_q <= '0;
    end else begin
      chan_s1_q <= chan_s0_q;
      chan_s2_q <= chan_s1_q;
      chan_s0_q <= next_s2;
    end
  end

  // STAGE 0
  smp_t sample_s0;
  logic start_s0;

  assign start_s0 = chan_s0_q.mode == ModeWait && time_i.sample == chan_s0_q.start_sample;

  if (Cfg.Bands > 1) begin : g_two_bands
    assign sample_s0 = smp_i[chan_s0_q.band];
  end else begin : g_one_band
    assign sample_s0 = smp_i[0];
  end

  logic start_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1_q <= 1'b0;
    end else begin
      start_s1_q <= start_s0;
    end
  end

  // NCOS
  logic                         nco_crossed;
  logic        [           1:0] nco_chips_crossed;
  logic                         nco_epoch;
  logic        [     ChipW-1:0] nco_chip;
  logic        [ CodeFracW-1:0] nco_frac;
  logic signed [     SlewW-1:0] nco_remainder;
  logic signed [     SlewW-1:0] nco_merged;
  logic        [CarrPhaseW-1:0] nco_carr_phase;
  logic        [CarrCycleW-1:0] nco_carr_cycles;

  svr_corr_nco u_nco (
      .clk            (clk),
      .rst_n          (rst_n),
      .chip_i         (chan_s0_q.chip),
      .frac_i         (chan_s0_q.frac),
      .code_inc_i     (chan_s0_q.code_inc),
      .remainder_i    (chan_s0_q.remainder),
      .pending_i      (chan_s0_q.pending),
      .length_i       (chan_s0_q.length),
      .carr_phase_i   (chan_s0_q.carr_phase),
      .carr_inc_i     (chan_s0_q.carr_inc),
      .carr_cycles_i  (chan_s0_q.carr_cycles),
      .crossed_o      (nco_crossed),
      .chips_crossed_o(nco_chips_crossed),
      .epoch_o        (nco_epoch),
      .chip_o         (nco_chip),
      .frac_o         (nco_frac),
      .remainder_o    (nco_remainder),
      .merged_o       (nco_merged),
      .carr_phase_o   (nco_carr_phase),
      .carr_cycles_o  (nco_carr_cycles)
  );

  // WIPE-OFF
  logic                     wiped_blank;
  logic signed [WipedW-1:0] wiped_i;
  logic signed [WipedW-1:0] wiped_q;

  svr_corr_wipe u_wipe (
      .clk    (clk),
      .rst_n  (rst_n),
      .blank_i(sample_s0.blank),
      .i_i    (sample_s0.i),
      .q_i    (sample_s0.q),
      .phase_i(chan_s0_q.carr_phase[CarrPhaseW-1-:4]),
      .blank_o(wiped_blank),
      .i_o    (wiped_i),
      .q_o    (wiped_q)
  );

  // GUARD CANDIDATES
  // The guard after 0, 1 or 2 prompt chips is formed here, so the next stage only
  // selects it by the chips the prompt crossed.
  logic [2:0][GuardW-1:0] guard_ahead;
  logic [2:0][GuardW-1:0] guard_ahead_q;

  always_comb begin
    for (int unsigned chips = 0; chips < 3; chips++) begin
      guard_ahead[chips] = chan_s0_q.guard;
      if (chan_s0_q.armed && !chan_s0_q.guard[GuardW-1]) begin
        guard_ahead[chips] = chan_s0_q.guard + GuardW'(chips);
        if (guard_ahead[chips] > GuardW'(CommitGuardChips)) begin
          guard_ahead[chips] = GuardW'(CommitGuardChips);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    guard_ahead_q <= guard_ahead;
  end

  // STAGE 1
  logic              running_s1;
  logic              track_s1;
  logic              epoch_s1;
  logic              dry_epoch_s1;
  logic              commit_s1;
  logic              close_s1;
  logic [GuardW-1:0] guard_s1;
  logic [NoiseW-1:0] noise_s1;
  logic              miss_s1;

  always_comb begin
    running_s1 = (chan_s1_q.mode == ModeDry || chan_s1_q.mode == ModeTrack) && !start_s1_q;
    track_s1   = chan_s1_q.mode == ModeTrack && !start_s1_q;
    epoch_s1   = running_s1 && nco_epoch;
    unique case (nco_chips_crossed)
      2'd0: guard_s1 = guard_ahead_q[0];
      2'd1: guard_s1 = guard_ahead_q[1];
      default: guard_s1 = guard_ahead_q[2];
    endcase
    dry_epoch_s1 = epoch_s1 && chan_s1_q.mode == ModeDry;
    commit_s1 = epoch_s1 && track_s1 && chan_s1_q.armed && guard_s1[GuardW-1];
    close_s1 = epoch_s1 && track_s1;
    noise_s1 = nco_crossed ? noise_step(chan_s1_q.noise) : chan_s1_q.noise;
  end

  // ARMS
  logic signed [NumArms-1:0][ProductW-1:0] product_i;
  logic signed [NumArms-1:0][ProductW-1:0] product_q;

  logic [CodeWordIdxW-1:0] lead_s1;
  logic [CodeWordIdxW-1:0] trail_s1;

  svr_corr_arms u_arms (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_i      (chan_s0_q.chip),
      .frac_i      (chan_s0_q.frac),
      .length_i    (chan_s0_q.length),
      .offsets_i   (chan_s0_q.offsets),
      .pilot_i     (chan_s1_q.window.ring[CompPilot]),
      .data_i      (chan_s1_q.window.ring[chan_s1_q.window.single ? CompPilot : CompData]),
      .modulation_i(chan_s1_q.modulation),
      .sinboc_i    (chan_s1_q.sinboc),
      .new_code_i  (chan_s1_q.new_code),
      .noise_i     (chan_s1_q.noise[NoiseW-1]),
      .enable_i    (track_s1),
      .wiped_i_i   (wiped_i),
      .wiped_q_i   (wiped_q),
      .product_i_o (product_i),
      .product_q_o (product_q),
      .lead_word_o (lead_s1),
      .trail_word_o(trail_s1),
      .miss_o      (miss_s1)
  );

  // COMMAND AND UPDATE OPERANDS
  // The generation compares and the slew sum of stage 2 are formed here for
  // both generations a commit can leave, so stage 2 only selects.
  logic                    cmd_gen_same_s1;
  logic                    cmd_gen_next_s1;
  logic                    upd_gen_same_s1;
  logic                    upd_gen_next_s1;
  logic                    upd_gen_cmd_s1;
  logic                    cmd_restarts_s1;
  logic signed [SlewW-1:0] slewed_s1;

  always_comb begin
    cmd_restarts_s1 = cmd_valid_q && (cmd_q.op == CmdStart || cmd_q.op == CmdStop);
    cmd_gen_same_s1 = cmd_q.gen == chan_s1_q.gen;
    cmd_gen_next_s1 = cmd_q.gen == chan_s1_q.gen + 1'b1;
    upd_gen_same_s1 = upd_q.gen == chan_s1_q.gen;
    upd_gen_next_s1 = upd_q.gen == chan_s1_q.gen + 1'b1;
    upd_gen_cmd_s1  = upd_q.gen == cmd_q.gen;
    slewed_s1       = slew_add(chan_s1_q.pending, cmd_q.slew);
  end

  // WRITE-BACK SELECTS
  // Stage 2 holds the same channel state as stage 1 one clock later, so the
  // source of every field of the write-back is chosen here and each field of
  // stage 2 is a one-hot select of registered values. Narrow control fields
  // are formed whole.
  typedef struct packed {
    logic restage;            // modulation, words and length from the staged set
    logic start;              // phases from the start command
    logic advance;            // phases from the NCO
    logic guard_clear;
    logic remainder_zero;
    logic remainder_merged;
    logic remainder_advance;
    logic pending_zero;
    logic pending_slew;       // the command's slew alone
    logic pending_slewed;     // the pending slew plus the command's
    logic carr_staged;
    logic carr_cmd;
    logic code_staged;
    logic code_cmd;
    logic upd;
    logic words_cmd;          // staged set from a start or arm
    logic start_cmd;          // start sample and phase from a start
  } write_select_t;

  write_select_t            select_s1;
  mode_e                    sampled_mode_s1;
  logic          [GenW-1:0] sampled_gen_s1;
  mode_e                    mode_s1;
  logic          [GenW-1:0] gen_s1;
  logic                     armed_s1;
  logic                     new_code_s1;

  always_comb begin
    logic cmd_start;
    logic cmd_stop;
    logic cmd_current;
    logic clear_pending;
    logic imm_carr;
    logic imm_code;
    logic cmd_slew;
    logic upd_matches;

    cmd_start = cmd_valid_q && cmd_q.op == CmdStart;
    cmd_stop = cmd_valid_q && cmd_q.op == CmdStop;
    cmd_current = commit_s1 ? cmd_gen_next_s1 : cmd_gen_same_s1;
    clear_pending = epoch_s1 && !dry_epoch_s1;
    imm_carr = cmd_valid_q && cmd_q.op == CmdImmCarr && cmd_current;
    imm_code = cmd_valid_q && cmd_q.op == CmdImmCode && cmd_current;
    cmd_slew = cmd_valid_q && cmd_q.op == CmdSlew && cmd_current;
    if (cmd_restarts_s1) begin
      upd_matches = upd_gen_cmd_s1;
    end else begin
      upd_matches = commit_s1 ? upd_gen_next_s1 : upd_gen_same_s1;
    end

    // sample, epoch and commit
    sampled_mode_s1 = chan_s1_q.mode;
    sampled_gen_s1 = chan_s1_q.gen;
    armed_s1 = chan_s1_q.armed;
    new_code_s1 = chan_s1_q.new_code;
    if (start_s1_q) begin
      sampled_mode_s1 = ModeDry;
      armed_s1 = 1'b0;
      new_code_s1 = 1'b0;
    end else if (dry_epoch_s1) begin
      sampled_mode_s1 = ModeTrack;
      new_code_s1 = 1'b1;
    end else if (commit_s1) begin
      sampled_gen_s1 = chan_s1_q.gen + 1'b1;
      armed_s1 = 1'b0;
      new_code_s1 = 1'b1;
    end else if (epoch_s1) begin
      new_code_s1 = 1'b0;
    end

    // command
    mode_s1 = sampled_mode_s1;
    gen_s1  = sampled_gen_s1;
    if (cmd_start || cmd_stop) begin
      mode_s1 = cmd_start ? ModeWait : ModeIdle;
      gen_s1 = cmd_q.gen;
      armed_s1 = 1'b0;
      new_code_s1 = 1'b0;
    end else if (cmd_valid_q && cmd_q.op == CmdArm) begin
      armed_s1 = 1'b1;
    end

    // field sources
    select_s1 = '0;
    select_s1.restage = start_s1_q || commit_s1;
    select_s1.start = start_s1_q;
    select_s1.advance = running_s1;
    select_s1.guard_clear = cmd_valid_q && cmd_q.op == CmdArm;
    select_s1.remainder_zero = cmd_restarts_s1 || start_s1_q || commit_s1;
    select_s1.remainder_merged = !select_s1.remainder_zero && clear_pending;
    select_s1.remainder_advance = !select_s1.remainder_zero && !clear_pending && running_s1;
    select_s1.pending_slew = cmd_slew && clear_pending;
    select_s1.pending_slewed = cmd_slew && !clear_pending;
    select_s1.pending_zero = !cmd_slew && (cmd_restarts_s1 || clear_pending);
    select_s1.upd = upd_valid_q && upd_matches;
    select_s1.carr_cmd = !select_s1.upd && imm_carr;
    select_s1.carr_staged = !select_s1.upd && !imm_carr && select_s1.restage;
    select_s1.code_cmd = !select_s1.upd && imm_code;
    select_s1.code_staged = !select_s1.upd && !imm_code && select_s1.restage;
    select_s1.words_cmd = cmd_start || cmd_valid_q && cmd_q.op == CmdArm;
    select_s1.start_cmd = cmd_start;
  end

  // STAGE 1 REGISTERS
  eng_event_t                   event_q;
  logic                         miss_q;
  logic                         dump_saturated;
  logic                         dry_epoch_s2_q;
  logic                         commit_s2_q;
  logic        [     ChipW-1:0] chip_s2_q;
  logic        [ CodeFracW-1:0] frac_s2_q;
  logic signed [     SlewW-1:0] remainder_s2_q;
  logic signed [     SlewW-1:0] merged_s2_q;
  logic        [CarrPhaseW-1:0] carr_phase_s2_q;
  logic        [CarrCycleW-1:0] carr_cycles_s2_q;
  logic        [    GuardW-1:0] guard_s2_q;
  logic        [    NoiseW-1:0] noise_s2_q;
  logic                         cmd_valid_s2_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the channel was decoded and the slew summed
  chcmd_t                       cmd_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         cmd_restarts_s2_q;
  logic signed [     SlewW-1:0] slewed_s2_q;
  logic        [CarrPhaseW-1:0] upd_carr_inc_s2_q;
  logic        [ CodeFracW-1:0] upd_code_inc_s2_q;
  write_select_t                select_s2_q;
  mode_e                        mode_s2_q;
  logic        [      GenW-1:0] gen_s2_q;
  logic                         armed_s2_q;
  logic                         new_code_s2_q;
  logic                         snap_running_s2_q;  // running after the sample, before the command
  logic        [      GenW-1:0] snap_gen_s2_q;

  always_ff @(posedge clk) begin
    chip_s2_q <= nco_chip;
    frac_s2_q <= nco_frac;
    remainder_s2_q <= nco_remainder;
    merged_s2_q <= nco_merged;
    carr_phase_s2_q <= nco_carr_phase;
    carr_cycles_s2_q <= nco_carr_cycles;
    guard_s2_q <= guard_s1;
    noise_s2_q <= noise_s1;
    cmd_s2_q <= cmd_q;
    slewed_s2_q <= slewed_s1;
    upd_carr_inc_s2_q <= upd_q.carr_inc;
    upd_code_inc_s2_q <= upd_q.code_inc;
    snap_gen_s2_q <= sampled_gen_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dry_epoch_s2_q <= 1'b0;
      commit_s2_q <= 1'b0;
      cmd_valid_s2_q <= 1'b0;
      cmd_restarts_s2_q <= 1'b0;
      select_s2_q <= '0;
      mode_s2_q <= ModeIdle;
      gen_s2_q <= '0;
      armed_s2_q <= 1'b0;
      new_code_s2_q <= 1'b0;
      snap_running_s2_q <= 1'b0;
      event_q <= '0;
      miss_q <= 1'b0;
    end else begin
      dry_epoch_s2_q <= dry_epoch_s1;
      commit_s2_q <= commit_s1;
      cmd_valid_s2_q <= cmd_valid_q;
      cmd_restarts_s2_q <= cmd_restarts_s1;
      select_s2_q <= select_s1;
      mode_s2_q <= mode_s1;
      gen_s2_q <= gen_s1;
      armed_s2_q <= armed_s1;
      new_code_s2_q <= new_code_s1;
      snap_running_s2_q <= start_s1_q || running_s1;
      event_q.valid <= running_s1 || start_s1_q;
      event_q.slot <= time_s1_q.slot;
      event_q.epoch <= epoch_s1;
      event_q.committed <= dry_epoch_s1 || commit_s1;
      event_q.chip <= start_s1_q ? chan_s1_q.start_chip : nco_chip;
      event_q.sample <= time_s1_q.sample;
      miss_q <= miss_s1;
    end
  end

  // The last sample of an integration is added, and its holding register
  // checked, in the clock of its event, so the dump, overrun and saturation
  // flags join the registered event here.
  logic dump_s2;
  logic drop_s2;

  always_comb begin
    event_o = event_q;
    event_o.dump = dump_s2;
    event_o.overrun = drop_s2;
    event_o.saturated = dump_saturated;
  end

  assign window_miss_o = miss_q;

  // STAGE 2
  logic    clear_s2;  // a start or stop command is applied after the sample
  window_t window_next;  // window after the sample, its landing word and requests

  assign clear_s2 = cmd_restarts_s2_q;

  // WRITE-BACK
  always_comb begin
    next_s2 = chan_s2_q;
    next_s2.mode = mode_s2_q;
    next_s2.gen = gen_s2_q;
    next_s2.armed = armed_s2_q;
    next_s2.new_code = new_code_s2_q;
    next_s2.window = window_next;

    // staged set of a start or commit
    if (select_s2_q.restage) begin
      next_s2.modulation = chan_s2_q.staged.modulation;
      next_s2.sinboc = chan_s2_q.staged.sinboc_replica;
      next_s2.band = chan_s2_q.staged.band;
      next_s2.offsets = chan_s2_q.staged.offsets;
      next_s2.length = chan_s2_q.window.next_length;
    end

    // phases
    if (select_s2_q.start) begin
      next_s2.carr_phase = '0;
      next_s2.carr_cycles = '0;
      next_s2.chip = chan_s2_q.start_chip;
      next_s2.frac = chan_s2_q.start_frac;
      next_s2.noise = NoiseW'(Slots) * NoiseW'(engine_i) + NoiseW'(time_s2_q.slot) + 1'b1;
    end else if (select_s2_q.advance) begin
      next_s2.carr_phase = carr_phase_s2_q;
      next_s2.carr_cycles = carr_cycles_s2_q;
      next_s2.chip = chip_s2_q;
      next_s2.frac = frac_s2_q;
      next_s2.noise = noise_s2_q;
    end

    // guard
    if (select_s2_q.guard_clear) begin
      next_s2.guard = '0;
    end else if (select_s2_q.advance) begin
      next_s2.guard = guard_s2_q;
    end

    // slew
    if (select_s2_q.remainder_zero) begin
      next_s2.remainder = '0;
    end else if (select_s2_q.remainder_merged) begin
      next_s2.remainder = merged_s2_q;
    end else if (select_s2_q.remainder_advance) begin
      next_s2.remainder = remainder_s2_q;
    end
    if (select_s2_q.pending_zero) begin
      next_s2.pending = '0;
    end else if (select_s2_q.pending_slew) begin
      next_s2.pending = cmd_s2_q.slew;
    end else if (select_s2_q.pending_slewed) begin
      next_s2.pending = slewed_s2_q;
    end

    // increments
    if (select_s2_q.upd) begin
      next_s2.carr_inc = upd_carr_inc_s2_q;
      next_s2.code_inc = upd_code_inc_s2_q;
    end else begin
      if (select_s2_q.carr_cmd) begin
        next_s2.carr_inc = cmd_s2_q.words.carr_inc;
      end else if (select_s2_q.carr_staged) begin
        next_s2.carr_inc = chan_s2_q.staged.carr_inc;
      end
      if (select_s2_q.code_cmd) begin
        next_s2.code_inc = cmd_s2_q.words.code_inc;
      end else if (select_s2_q.code_staged) begin
        next_s2.code_inc = chan_s2_q.staged.code_inc;
      end
    end

    // command words
    if (select_s2_q.words_cmd) begin
      next_s2.staged = cmd_s2_q.words;
    end
    if (select_s2_q.start_cmd) begin
      next_s2.start_sample = cmd_s2_q.start_sample;
      next_s2.start_chip   = cmd_s2_q.start_chip;
      next_s2.start_frac   = cmd_s2_q.start_frac;
    end
  end

  assign upd_written_o = select_s2_q.upd;

  // CHIP WINDOW
  // A start more than StartLead samples ahead can still be replaced by the
  // host, so the window holds back the words of its code until then.
  logic               start_far_s1;
  logic               start_far_s2_q;
  logic [SampleW-1:0] start_ahead_s1;

  always_comb begin
    if (cmd_valid_q && cmd_q.op == CmdStart) begin
      start_ahead_s1 = cmd_q.start_sample - time_s1_q.sample;
    end else begin
      start_ahead_s1 = chan_s1_q.start_sample - time_s1_q.sample;
    end
    start_far_s1 = mode_s1 == ModeWait && start_ahead_s1 > SampleW'(StartLead);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_far_s2_q <= 1'b0;
    end else begin
      start_far_s2_q <= start_far_s1;
    end
  end

  svr_corr_window #(
      .window_t    (window_t),
      .word_tag_t  (word_tag_t),
      .word_t      (word_t),
      .code_armed_t(code_armed_t)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_s0_i       (time_i.slot),
      .window_s0_i     (chan_s0_q.window),
      .slot_s1_i       (time_s1_q.slot),
      .window_s1_i     (chan_s1_q.window),
      .length_s1_i     (chan_s1_q.length),
      .track_s1_i      (track_s1),
      .lead_s1_i       (lead_s1),
      .trail_s1_i      (trail_s1),
      .slot_s2_i       (time_s2_q.slot),
      .window_s2_i     (chan_s2_q.window),
      .switch_s2_i     (dry_epoch_s2_q || commit_s2_q),
      .restart_s2_i    (clear_s2),
      .start_far_s2_i  (start_far_s2_q),
      .window_o        (window_next),
      .word_req_valid_o(word_req_valid_o),
      .word_req_ready_i(word_req_ready_i),
      .word_req_o      (word_req_o),
      .word_valid_i    (word_valid_i),
      .word_i          (word_i),
      .word_credit_o   (word_credit_o),
      .armed_valid_i   (armed_valid_i),
      .armed_i         (armed_i)
  );

  // ACCUMULATORS
  svr_corr_accum #(
      .dump_t(dump_t)
  ) u_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .product_i_i  (product_i),
      .product_q_i  (product_q),
      .add_i        (track_s1 && !wiped_blank),
      .blank_i      (track_s1 && wiped_blank),
      .close_i      (close_s1),
      .slot_s1_i    (time_s1_q.slot),
      .clear_i      (clear_s2),
      .gen_i        (chan_s2_q.gen),
      .sample_i     (time_s2_q.sample),
      .carr_inc_i   (chan_s2_q.carr_inc),
      .code_inc_i   (chan_s2_q.code_inc),
      .dump_o       (dump_s2),
      .drop_o       (drop_s2),
      .free_i       (dump_read_i),
      .read_select_i(dump_read_q),
      .read_data_o  (dump_read_data_o),
      .saturated_o  (dump_saturated),
      .overrun_o    (overrun_o),
      .saturation_o (saturation_o)
  );

  // SNAPSHOTS
  // A snapshot is the state after the sample and before the command, with
  // the increments after both. The snapshots ride a ring of three registers
  // in step with the channel state, so a read selects a ring stage.
  snapshot_t snap_s0_q;  // channel of stage 0
  snapshot_t snap_s1_q;
  snapshot_t snap_s2_q;
  snapshot_t snap_next;

  always_comb begin
    snap_next = snap_s2_q;
    if (time_s2_q.tic) begin
      snap_next.chip = snap_running_s2_q ? next_s2.chip : '0;
      snap_next.frac = snap_running_s2_q ? next_s2.frac : '0;
      snap_next.carr_phase = snap_running_s2_q ? next_s2.carr_phase : '0;
      snap_next.carr_cycles = snap_running_s2_q ? next_s2.carr_cycles : '0;
      snap_next.carr_inc = snap_running_s2_q ? next_s2.carr_inc : '0;
      snap_next.code_inc = snap_running_s2_q ? next_s2.code_inc : '0;
      snap_next.gen = snap_gen_s2_q;
      snap_next.running = snap_running_s2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_s0_q <= '0;
      snap_s1_q <= '0;
      snap_s2_q <= '0;
    end else begin
      snap_s0_q <= snap_next;
      snap_s1_q <= snap_s0_q;
      snap_s2_q <= snap_s1_q;
    end
  end

  assign snap_read_data_o = (snap_read_q[0] ? snap_s0_q : '0)
      | (snap_read_q[1] ? snap_s1_q : '0)
      | (snap_read_q[2] ? snap_s2_q : '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_start_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid_q && cmd_q.op == CmdStart |-> cmd_q.start_sample > time_s1_q.sample + 1)
  else $error("start accepted for a sample that is not ahead");

  a_no_arm_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid_s2_q && cmd_s2_q.op == CmdArm |-> chan_s2_q.mode != ModeWait)
  else $error("commit armed while a start is pending");

  a_chip_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chan_s0_q.mode == ModeDry || chan_s0_q.mode == ModeTrack) |-> LengthW'(chan_s0_q.chip) < chan_s0_q.length)
  else $error("prompt chip outside the code");

  a_start_chip_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_s1_q |-> LengthW'(chan_s1_q.start_chip) < chan_s1_q.window.next_length)
  else $error("start chip outside the started code");

  a_code_long_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_s1_q || commit_s1 |-> chan_s1_q.window.next_length >= LengthW'(2))
  else $error("code shorter than two chips");

  a_start_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n) start_s1_q |-> chan_s1_q.window.next_known)
  else $error("start sample reached before the armed notice of its code");

  a_commit_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n) commit_s1 |-> chan_s1_q.window.next_known)
  else $error("commit epoch reached before the armed notice of its code");

  a_commit_after_guard :
  assert property (@(posedge clk) disable iff (!rst_n) commit_s1 |-> guard_s1 == GuardW'(CommitGuardChips))
  else $error("commit before its guard");

  a_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) time_i.slot < SlotW'(Slots))
  else $error("slot index out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
