// LOOP LATENCY, STALE DUMPS, NOISE AND WINDOW PATH
localparam logic [19:0] SampleLo = 20'h0_1000;
localparam int GoldLength = 1023;

longint dump_seen_at[Channels];  // clock of each channel's last dump event

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    foreach (dump_seen_at[c]) dump_seen_at[c] = -1;
  end else begin
    for (int e = 0; e < Engines; e++)
      if (u_dut.engine_events[e].valid && u_dut.engine_events[e].dump)
        dump_seen_at[3*e+int'(u_dut.engine_events[e].slot)] = longint'(clocks);
  end
end

task automatic check_window_misses();
  int misses = int'(u_dut.u_corr.window_misses_o);
  $display("window misses: %0d", misses);
  if (misses != 0) fail($sformatf("%0d channel samples missed a window word", misses));
endtask

task automatic check_gold_misses();
  int misses = int'(u_dut.u_code.gold_miss_o);
  $display("Gold misses: %0d", misses);
  if (misses != 0) fail($sformatf("%0d Gold misses in the code unit", misses));
endtask

task automatic wait_new_dump(int channel, longint seen);
  while (dump_seen_at[channel] <= seen) @(posedge clk);
endtask

task automatic wait_until_clock(longint target);
  while (longint'(clocks) < target) @(posedge clk);
endtask

// Gold pair of the C/A generators, G2 set by its initial state. Both components of a slot
// differ by their G2 state.
function automatic void gold_generators(logic [13:0] pilot_g2, logic [13:0] data_g2, output logic [31:0] gold[8]);
  gold = '{32'h0000_0204, 32'h0000_03FF, 32'h0000_03A6, 32'(pilot_g2),
           32'h0000_0204, 32'h0000_03FF, 32'h0000_03A6, 32'(data_g2)};
endfunction

task automatic write_gold_slot(int slot, logic [13:0] pilot_g2, logic [13:0] data_g2);
  logic [31:0] gold[8];
  gold_generators(pilot_g2, data_g2, gold);
  write_slot(slot, GoldLength, 1'b0, 0, 0, 32'h0001_0000, 32'h0001_0000, gold);
endtask

function automatic chan_cfg_t bpsk10_config(int slot, int channel, int very = 2048);
  chan_cfg_t cfg;
  cfg = '{slot: slot, modulation: 1, band: 0, carr_inc: 32'h0131_0000 + 32'(channel * 'h0021_0000),
          code_inc: Bpsk10Rate + 32'(channel * 97), early_late: 1024, very: very, epoch_modulus: 'h0101, loop: 0};
  return cfg;
endfunction

// HOST TRAFFIC AROUND A LONE DUMP
// Channel 0 dumps alone every 410 samples with its loops closed, and lock set 1 makes it
// jump at every live dump, so a loop slew is in flight after each dump. Every other dump meets
// one host access or command, issued at an offset from the predicted dump clock, and the
// k-th command of a kind gets offset 7k modulo 120, from 40 clocks before the dump to 79
// after it, so the default 1,080 rounds give every kind every offset.
// Channels 1 and 2 run a 1,023-chip code in software mode and take the commands aimed at
// other channels. Slews go to channel 1 only away from its epochs, because a slew whose
// write spans an epoch has no single outcome.
localparam int HostKinds = 9;
localparam int OffsetFirst = -40;
localparam int OffsetSpan = 120;

task automatic host_command(int kind, int round);
  case (kind)
    0: wr(chan_reg(2, 'h28), 1);
    1: wr(chan_reg(2, 'h28), 4);
    2: wr(chan_reg(0, 'h28), 2);
    3: wr(chan_reg(1, 'h30), (round % 2 == 0 ? 32'sd3 : -32'sd3) <<< 18);
    4: wr(chan_reg(1, 'h38), 32'h0123_4567 + 32'(round * 'h100));
    5: wr(chan_reg(1, 'h3C), 32'h0800_0000);
    6: begin
      logic [31:0] data;
      rd(chan_reg(0, 'h88), data);
      rd(chan_reg(0, 'h2C), data);
      rd(SampleLo, data);
    end
    7: begin
      wr(chan_reg(2, 'h0C), 32'h0800_0400);
      wr(IrqEnable, 32'(round & 'h1));
      wr(CodeBase + 20'(4 * 5000), 32'(round * 'h9E37_79B9));
    end
    default: begin
      wr(TicPeriod, 4096);
      wr(TicCtrl, 1);
      wr(MeasEnLo, 1);
    end
  endcase
endtask

task automatic test_latency_host_cmds();
  chan_cfg_t cfg;
  int rounds = HostKinds * OffsetSpan;
  int gen;
  longint previous, period, target, issued_at;
  longint last_issue = -1;
  int last_kind = 0;
  bit met[HostKinds][OffsetSpan];
  int skips = 0;
  void'($value$plusargs("rounds=%d", rounds));
  clock_limit = 64'(rounds) * 3000 + 400_000;
  bring_up();
  if (Channels < 3) begin
    fail("the host traffic test needs three channels");
    return;
  end
  ring_setup(0, 32'h1000_0000, 18);
  ring_setup(1, 32'h2000_0000, 16);
  load_random_code(63, 1000, 128);
  load_random_code(1, 0, 1023);
  write_loop_set(2, 410.0 / SampleRate, 200.0, 100.0, 50.0, BpskErrorLsb / 10.0, 0.0);
  wr(LockSetBase + 20'h40, 1);
  wr(LockSetBase + 20'h44, 32'h0000_0100);
  release_input();
  latency_reseeds_too = 1'b1;

  // Channels
  start_fast_loops(1, loop_word(1'b1, 2, 1));
  cfg = short_code_config(32'h0800_0000);
  cfg.slot = 1;
  cfg.modulation = 0;
  for (int c = 1; c < 3; c++) begin
    cfg.carr_inc = 32'h0123_4567 + 32'(c * 'h10_0000);
    stage_channel(c, cfg);
    write_start_sample(c, period_now() + 300, 17 * c);
    wr(chan_reg(c, 'h28), 1);
  end
  current_gen(1, gen);
  set_cmd_gen(1, gen);
  wr(MeasEnLo, 1);
  wr(TicPeriod, 4096);
  wr(TicCtrl, 1);

  // Dump period
  wait_new_dump(0, 0);
  previous = dump_seen_at[0];
  wait_new_dump(0, previous);
  period = dump_seen_at[0] - previous;
  $display("channel 0 dumps every %0d clocks", period);

  for (int round = 0; round < rounds; round++) begin
    int kind = round % HostKinds;
    int offset = (7 * (round / HostKinds)) % OffsetSpan + OffsetFirst;
    previous = dump_seen_at[0];
    wait_new_dump(0, previous);
    if (dump_seen_at[0] - previous < period + 30) period = dump_seen_at[0] - previous;

    // Offset met by the last command, against the dump nearest to it
    if (last_issue >= 0) begin
      longint from_previous = last_issue - previous;
      longint from_next = last_issue - dump_seen_at[0];
      longint nearest = -from_next < from_previous ? from_next : from_previous;
      if (nearest >= OffsetFirst && nearest < OffsetFirst + OffsetSpan) met[last_kind][nearest-OffsetFirst] = 1'b1;
    end

    // Setup writes come right after the dump, far from the next one
    target = dump_seen_at[0] + period + offset;
    if (kind == 0) write_start_sample(2, period_now() + 640, 33);
    if (kind == 3) begin
      longint epoch;
      next_epoch(1, epoch, 0);
      if (epoch < period_now() + (target - longint'(clocks)) / 3 + 40) begin
        kind = 6;
        skips++;
      end
    end
    if (offset < 0 && longint'(clocks) > target - 3) begin
      skips++;
      continue;
    end
    wait_until_clock(target);
    issued_at = longint'(clocks);
    host_command(kind, round);
    last_issue = issued_at;
    last_kind = kind;
    if (round % 30 == 29) begin
      check_ring(0);
      check_ring(1);
    end
  end
  final_ring(0);
  final_ring(1);

  // Coverage of the offsets
  for (int kind = 0; kind < HostKinds; kind++) begin
    int count = 0;
    for (int k = 0; k < OffsetSpan; k++) count += met[kind][k];
    $display("command kind %0d met the dump at %0d of %0d offsets", kind, count, OffsetSpan);
  end
  $display("%0d rounds, %0d skipped or moved", rounds, skips);
  check_e1_slew_drops();
  if (latency_count < rounds / 2) fail($sformatf("only %0d loop updates in %0d rounds", latency_count, rounds));
  check_window_misses();
endtask

`SVR_TEST(latency_host_cmds)

// STALE DUMPS AND STALE LOOP SLEWS
// Lock set 1 jumps on every live dump it is allowed to: R is 0, so every VE power is a hit,
// J is 1 and the hold-off of 15 leaves the 16th live dump after each jump free to jump.
// Channel 1 commits on such a dump. With the loop queue idle the commit dump is live, it
// jumps, and svr_ctx drops its slew as stale, because the commit raised the generation in
// the dump's own sample. Behind a dump of channel 0 in the sample before, or in the same
// sample, the commit's reseed waits when the dump issues, so the dump is stale and must
// not jump.
task automatic stale_setup(output longint jump_epoch);
  chan_cfg_t cfg;
  longint started;
  int gen;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  load_random_code(63, 1000, 128);
  load_random_code(62, 1100, 128);
  wr(LockSetBase + 20'h40, 1);
  wr(LockSetBase + 20'h44, 32'h0F00_0100);
  release_input();
  cfg = short_code_config(QuarterRate);
  cfg.modulation = 0;
  stage_channel(0, cfg);
  cfg.loop = 32'h0000_0100;
  cfg.carr_inc = 32'h0234_5678;
  stage_channel(1, cfg);
  started = longint'(clocks);
  write_start_sample(1, period_now() + 600, 0);
  wr(chan_reg(1, 'h28), 1);
  write_start_sample(0, period_now() + 600, 64);
  wr(chan_reg(0, 'h28), 1);
  current_gen(0, gen);
  set_cmd_gen(0, gen);

  // The first live dump jumps
  stale_scan_from = ring_checked[0];
  wait_new_dump(1, started);
  wait_clocks(3000);
  find_jump(0, jump_epoch);
endtask

// Sample of the first dump of channel 1 after a sample that the records show jumped
logic [31:0] stale_scan_from;

task automatic find_jump(longint after, output longint sample);
  sample = -1;
  check_ring(0);
  for (logic [31:0] index = stale_scan_from; index != ring_checked[0]; index++) begin
    int words[32];
    longint at;
    read_record(0, index, words);
    at = longint'(unsigned'(words[2])) | (longint'(words[3] & 'hFFFF) << 32);
    if ((words[0] & 'hF) == 1 && ((words[0] >> 4) & 'hFF) == 1 && at > after && words[22][26] && sample < 0)
      sample = at;
  end
  stale_scan_from = ring_checked[0];
  if (sample < 0) fail($sformatf("no jump of channel 1 in the records after sample %0d", after));
endtask

// One commit of channel 1 on the 16th live dump after a jump, the next that may jump.
// The channel runs 512 samples per epoch without jumps in between, so the commit epoch
// is predicted from the jump's own sample once its slew has moved the code. The jump is
// found in the records some epochs later, and the model predicts no epoch that it has
// already run past. Channel 0 is then moved to dump lead samples before that epoch,
// unless lead is negative. The new generation's first live dump jumps again.
task automatic stale_round(int lead, bit expect_stale, inout longint jump_epoch);
  longint epoch = jump_epoch;
  longint target, phase, retard, aligned;
  logic [31:0] drops_before, drops_after;
  int words[32];
  bit found;
  int stage_slot;
  wait_model();
  target = svr_model_next_epoch(1, jump_epoch + 15 * 512 + 256);

  // Channel 0 dumps lead samples before the commit epoch
  if (lead >= 0) begin
    next_epoch(0, phase, 20);
    wait_period(phase + 3);
    retard = (target - lead - phase) % 512;
    if (retard < 0) retard += 512;
    if (retard != 0) wr(chan_reg(0, 'h30), -(32'(retard) << 18));
    later_epoch(0, 2, phase);
    aligned = svr_model_next_epoch(0, target - lead - 1);
    if (aligned != target - lead)
      fail($sformatf("channel 0 epoch at %0d, wanted %0d samples before the commit epoch %0d", aligned, lead, target));
  end

  // Arm after the epoch before, so the commit falls on the target
  wait_period(target - 512 + 3);
  rd(SlewDrops, drops_before);
  stage_slot = (target / 512) % 2 == 0 ? 62 : 63;
  wr(chan_reg(1, 'h00), 32'(stage_slot));
  wr(chan_reg(1, 'h28), 2);
  epoch = target - 512;
  later_epoch(1, 1, epoch);
  if (epoch != target) fail($sformatf("commit epoch %0d, planned %0d", epoch, target));
  wait_period(epoch + 200);
  rd(SlewDrops, drops_after);
  wait_model();
  if (drops_after != 32'(svr_model_slew_drops()))
    fail($sformatf("SLEW_DROPS %0d, the model dropped %0d stale loop slews", drops_after, svr_model_slew_drops()));
  check_ring(0);
  find_record(0, 1, epoch, 1, words, found);
  if (!found) begin
    fail($sformatf("no dump record of the commit epoch %0d", epoch));
  end else begin
    $display("commit at sample %0d, channel 0 %0d samples before: dump %s%s, SLEW_DROPS %0d to %0d", epoch, lead,
             words[22][27] ? "stale" : "live", words[22][26] ? " and jumped" : "", drops_before, drops_after);
    if (words[22][27] != expect_stale)
      fail($sformatf("commit dump at %0d is %s", epoch, words[22][27] ? "stale" : "live"));
    if (expect_stale && (words[22][26] || drops_after != drops_before))
      fail($sformatf("stale commit dump at %0d jumped or a slew was dropped", epoch));
    if (!expect_stale && (!words[22][26] || drops_after != drops_before + 1))
      fail($sformatf("live commit dump at %0d: jumped %0b, %0d slews dropped", epoch, words[22][26],
                     drops_after - drops_before));
  end
  later_epoch(1, 2, epoch);
  find_jump(target, jump_epoch);
endtask

task automatic test_stale_jump();
  longint jump_epoch;
  int leads[3] = '{1, 0, 1};
  if (Channels < 2) begin
    fail("the stale dump test needs two channels");
    return;
  end
  stale_setup(jump_epoch);
  foreach (leads[k]) stale_round(leads[k], 1'b1, jump_epoch);
  run_and_check(20000, 10000);
  final_ring(0);
  check_window_misses();
endtask

task automatic test_stale_slew();
  longint jump_epoch;
  if (Channels < 2) begin
    fail("the stale slew test needs two channels");
    return;
  end
  stale_setup(jump_epoch);
  for (int round = 0; round < 3; round++) stale_round(-1, 1'b0, jump_epoch);
  run_and_check(20000, 10000);
  final_ring(0);
  check_window_misses();
endtask

`SVR_TEST(stale_jump)
`SVR_TEST(stale_slew)

// NOISE WITHOUT LOCK
// Every channel of the build runs its own random code on band noise alone, with closed
// loops and the lock settings left at reset. No dump may show phase or code lock. The
// noise of the band is reseeded from the test seed.
task automatic test_noise_no_lock();
  svr_rf_band rf_band = u_rf.band(0);
  int dumps_wanted = 100;
  int dumps[];
  int locked[];
  logic [31:0] next_index;
  longint start;
  chan_cfg_t cfg;
  void'($value$plusargs("dumps=%d", dumps_wanted));
  clock_limit = 64'(dumps_wanted + 30) * 98208 + 1_000_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  rf_band.seed = 64'(seed) * 7919 + 3;
  rf_band.restart();
  for (int c = 0; c < Channels; c++) load_random_code(c, 40 * c, 1023);
  write_loop_set(1, 1.0e-3, 60.0, 40.0, 20.0);
  release_input();
  wait_clocks(600);

  // Channels
  start = period_now() + 300 + 40 * Channels;
  for (int c = 0; c < Channels; c++) begin
    cfg = '{slot: c, modulation: 0, band: 0, carr_inc: carrier_word(rf_band.if_hz + 300.0 * c - 500.0),
            code_inc: 32'h0800_0000, early_late: 2048, very: 3072, epoch_modulus: 'h0101, loop: loop_word(1'b1, 1, 0)};
    stage_channel(c, cfg);
    start_channel(c, start, int'($urandom_range(1022)), $urandom);
  end
  dumps = new[Channels];
  locked = new[Channels];
  next_index = ring_checked[0];

  // Records
  while (1) begin
    int fewest = dumps_wanted;
    wait_clocks(10 * 98208);
    check_ring(0);
    for (logic [31:0] index = next_index; index != ring_checked[0]; index++) begin
      int words[32];
      int c;
      read_record(0, index, words);
      if ((words[0] & 'hF) != 1) continue;
      c = (words[0] >> 4) & 'hFF;
      if (c >= Channels || words[22][27]) continue;
      dumps[c]++;
      if (words[0][24] || words[0][25]) begin
        if (locked[c] == 0)
          fail($sformatf("channel %0d on noise declares %s%s lock at dump %0d", c, words[0][24] ? "phase " : "",
                         words[0][25] ? "code" : "", dumps[c]));
        locked[c]++;
      end
    end
    next_index = ring_checked[0];
    foreach (dumps[c]) if (dumps[c] < fewest) fewest = dumps[c];
    if (fewest >= dumps_wanted) break;
  end
  final_ring(0);
  for (int c = 0; c < Channels; c++) begin
    logic [31:0] status;
    rd(chan_reg(c, 'h2C), status);
    $display("channel %0d: %0d dumps, %0d with a lock flag, STATUS %08h", c, dumps[c], locked[c], status);
    if (status[17] || status[18]) fail($sformatf("channel %0d on noise ends with STATUS %08h", c, status));
  end
  check_window_misses();
endtask

`SVR_TEST(noise_no_lock)

// An arm taken near 64 chips before an epoch may commit at that epoch or the next, so
// arms at random phases keep 30 samples away from that point at the BPSK(10) rate.
task automatic avoid_guard_edge(int channel);
  longint epoch;
  next_epoch(channel, epoch, 0);
  if (epoch - period_now() > 175 && epoch - period_now() < 235) wait_period(epoch - 150);
endtask

// WINDOW PATH: COMMITS WITH WORDS IN FLIGHT
// Every channel runs a BPSK(10) memory code, and commits to another memory slot are armed
// at random phases. Some arms are followed by a second arm, which is refused and changes
// nothing, and some by a start onto the live channel before the commit epoch, which
// replaces the pending code.
task automatic test_win_commit_inflight();
  longint start;
  int rounds = 60;
  int slot_of[];
  int arms = 0, rearms = 0, restarts = 0;
  void'($value$plusargs("rounds=%d", rounds));
  clock_limit = 64'(rounds) * 6000 + 600_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  load_random_code(0, 0, 2046);
  load_random_code(1, 100, 1536);
  load_random_code(2, 200, 1000);
  release_input();
  slot_of = new[Channels];
  start = period_now() + 400 + 40 * Channels;
  for (int c = 0; c < Channels; c++) begin
    slot_of[c] = c % 3;
    stage_channel(c, bpsk10_config(slot_of[c], c));
    start_channel(c, start, 37 * c, 32'(c * 'h1357_9BDF));
  end
  wait_period(start + 8000);

  for (int round = 0; round < rounds; round++) begin
    int c = int'($urandom_range(Channels - 1));
    logic [31:0] status;
    int choice = int'($urandom_range(3));
    wait_clocks(int'($urandom_range(6000)));
    rd(chan_reg(c, 'h2C), status);
    if (status[2:1] != 0) continue;
    avoid_guard_edge(c);
    slot_of[c] = (slot_of[c] + 1 + int'($urandom_range(1))) % 3;
    wr(chan_reg(c, 'h00), 32'(slot_of[c]) | (32'(1) << 8));
    wr(chan_reg(c, 'h28), 2);
    arms++;
    if (choice == 0) begin
      wr(chan_reg(c, 'h28), 2, SlvErr);
      rearms++;
    end else if (choice == 1) begin
      slot_of[c] = (slot_of[c] + 1) % 3;
      wr(chan_reg(c, 'h00), 32'(slot_of[c]) | (32'(1) << 8));
      write_start_sample(c, period_now() + 120, int'($urandom_range(999)), $urandom);
      wr(chan_reg(c, 'h28), 1);
      restarts++;
    end
    if (round % 8 == 7) check_ring(0);
  end
  run_and_check(60000, 20000);
  final_ring(0);
  $display("%0d arms, %0d refused second arms, %0d starts over an armed commit", arms, rearms, restarts);
  check_window_misses();
endtask

`SVR_TEST(win_commit_inflight)

// WINDOW PATH: THREE GOLD ARMS ON ONE ENGINE
// Channels 0 to 2 share engine 0 and run two-component Gold codes at BPSK(10). Each round
// stages the other Gold slot on all three and arms them in consecutive writes, the first
// so that its arm is taken 64 chips (CommitGuardChips) ahead of an epoch. The arm is aimed
// by the time a CONTROL response took before, and the crossings left at the end of the
// write are reported. A Gold start at the minimum lead follows.
task automatic test_win_gold_arm3();
  longint start, epoch, aim, answered;
  longint control_clocks = 12;
  int gold_slot = 2;
  bit accepted;
  clock_limit = 2_000_000;
  bring_up();
  if (Channels < 3) begin
    fail("the Gold arm test needs three channels");
    return;
  end
  ring_setup(0, 32'h1000_0000, 18);
  write_gold_slot(2, 14'h155, 14'h2AA);
  write_gold_slot(3, 14'h1C7, 14'h0F3);
  release_input();
  start = period_now() + 400 + 40 * Channels;
  for (int c = 0; c < 3; c++) begin
    stage_channel(c, bpsk10_config(2, c));
    start_channel(c, start, 211 * c, 32'(c * 'h2468_ACE0));
  end
  wait_period(start + 4000);

  for (int round = 0; round < 4; round++) begin
    longint issued;
    real chips_left;
    gold_slot = gold_slot == 2 ? 3 : 2;
    for (int c = 0; c < 3; c++) wr(chan_reg(c, 'h00), 32'(gold_slot) | (32'(1) << 8));

    // 205 samples at 0.3125 chip are 64.06 chips, so the commit falls on this epoch
    next_epoch(0, epoch, 400);
    aim = origin + 3 * (epoch - 205) - control_clocks;
    if (longint'(cycle) > aim) begin
      epoch = svr_model_next_epoch(0, epoch + 1);
      aim = origin + 3 * (epoch - 205) - control_clocks;
    end
    while (longint'(cycle) < aim) @(posedge clk);
    issued = longint'(cycle);
    wr(chan_reg(0, 'h28), 2);
    answered = longint'(cycle);
    wr(chan_reg(1, 'h28), 2);
    wr(chan_reg(2, 'h28), 2);
    chips_left = (epoch - (answered - origin) / 3) * 0.3125;
    $display("round %0d: arm of channel 0 answered %.2f chips before its epoch %0d", round, chips_left, epoch);
    control_clocks = answered - issued;
    later_epoch(0, 2, epoch);
    check_ring(0);
  end

  // Gold start at the minimum lead, retried one sample later while it is refused
  stage_channel(1, bpsk10_config(gold_slot, 1));
  accepted = 1'b0;
  write_start_sample(1, 0, 5);
  for (int extra = -10; extra < 12 && !accepted; extra++) begin
    logic [1:0] resp;
    longint first;
    longint lead = longint'(StartLead) + (2 * control_clocks + 2) / 3 + extra;
    first = period_now() + lead;
    wr(chan_reg(1, 'h18), first[31:0]);
    reg_write(chan_reg(1, 'h28), 1, resp);
    accepted = resp == Okay;
    $display("Gold start at %0d samples after the write of its sample began: %s", lead,
             accepted ? "accepted" : "refused");
  end
  if (!accepted) fail("no Gold start near the minimum lead was accepted");
  run_and_check(60000, 20000);
  final_ring(0);
  check_window_misses();
endtask

`SVR_TEST(win_gold_arm3)

// WINDOW PATH: GOLD TO GOLD COMMIT
// Channel 0 commits between two Gold slots at BPSK(10) while channels 1 and 2 keep four
// Gold streams busy, so with its own data component five streams load the generator.
// The VE and VL offset of 0.83 chip makes the earliest arm cross the old wrap about eight
// clocks before the epoch.
task automatic test_win_gold_commit();
  longint start, epoch;
  int gold_slot = 2;
  clock_limit = 2_000_000;
  bring_up();
  if (Channels < 3) begin
    fail("the Gold commit test needs three channels");
    return;
  end
  ring_setup(0, 32'h1000_0000, 18);
  write_gold_slot(2, 14'h155, 14'h2AA);
  write_gold_slot(3, 14'h1C7, 14'h0F3);
  write_gold_slot(4, 14'h33C, 14'h0B5);
  release_input();
  start = period_now() + 400 + 40 * Channels;
  for (int c = 0; c < 3; c++) begin
    stage_channel(c, bpsk10_config(c == 0 ? 2 : 4, c, 3400));
    start_channel(c, start, 307 * c, 32'(c * 'h1111_1111));
  end
  wait_period(start + 4000);
  for (int round = 0; round < 6; round++) begin
    gold_slot = gold_slot == 2 ? 3 : 2;
    wr(chan_reg(0, 'h00), 32'(gold_slot) | (32'(1) << 8));
    next_epoch(0, epoch, 20);
    wait_period(epoch + 3 + int'($urandom_range(2000)));
    avoid_guard_edge(0);
    wr(chan_reg(0, 'h28), 2);
    later_epoch(0, 2, epoch);
    check_ring(0);
  end
  run_and_check(30000, 10000);
  final_ring(0);
  check_window_misses();
endtask

`SVR_TEST(win_gold_commit)

// WINDOW PATH: SLOT WRITES WHILE IN USE
// Writes to a slot that a channel tracks, and to the slot of an armed commit before its
// epoch, answer SLVERR and change nothing. After the commit the old slot is free.
task automatic expect_slot_refused(int slot, int first_word, string when);
  logic [19:0] base = SlotBase + 20'(slot * 'h40);
  logic [31:0] code, source, init, word, secondary;
  rd(base + 'h00, code);
  rd(base + 'h10, source);
  rd(base + 'h18, init);
  rd(CodeBase + 20'(4 * first_word), word);
  rd(20'h0_6000 + 20'(slot * 'h20), secondary);
  wr(base + 'h00, 32'd256, SlvErr);
  wr(base + 'h10, source ^ 32'h0000_0001, SlvErr);
  wr(base + 'h18, init ^ 32'h0000_0101, SlvErr);
  wr(20'h0_6000 + 20'(slot * 'h20), ~secondary, SlvErr);
  if (!source[16]) wr(CodeBase + 20'(4 * first_word), ~word, SlvErr);
  rd_expect(base + 'h00, code);
  rd_expect(base + 'h10, source);
  rd_expect(base + 'h18, init);
  rd_expect(CodeBase + 20'(4 * first_word), word);
  rd_expect(20'h0_6000 + 20'(slot * 'h20), secondary);
  $display("slot %0d refused %s", slot, when);
endtask

task automatic test_win_slot_rewrite();
  longint start, epoch;
  clock_limit = 2_000_000;
  bring_up();
  if (Channels < 2) begin
    fail("the slot rewrite test needs two channels");
    return;
  end
  ring_setup(0, 32'h1000_0000, 18);
  load_random_code(0, 0, 1023);
  load_random_code(1, 100, 1023);
  write_gold_slot(2, 14'h155, 14'h2AA);
  release_input();
  start = period_now() + 400 + 40 * Channels;
  stage_channel(0, bpsk10_config(0, 0));
  start_channel(0, start, 100, 0);
  stage_channel(1, bpsk10_config(1, 1));
  start_channel(1, start, 500, 0);

  // Tracking
  wait_period(start + 4000);
  expect_slot_refused(0, 0, "while channel 0 tracks it");
  expect_slot_refused(1, 100, "while channel 1 tracks it");

  // Armed, before the epoch
  next_epoch(1, epoch, 20);
  wait_period(epoch + 3);
  wr(chan_reg(1, 'h00), 32'(2) | (32'(1) << 8));
  wr(chan_reg(1, 'h28), 2);
  expect_slot_refused(2, 0, "between the arm and the commit epoch");
  expect_slot_refused(1, 100, "while its channel is armed away from it");
  later_epoch(1, 2, epoch);
  check_ring(0);

  // Slot 1 is free after the commit, slot 2 is now tracked
  wait_clocks(200);
  wr(SlotBase + 20'(1 * 'h40), 32'd1023);
  expect_slot_refused(2, 0, "after the commit onto it");
  run_and_check(30000, 10000);
  final_ring(0);
  check_window_misses();
endtask

`SVR_TEST(win_slot_rewrite)

// WINDOW PATH: EVERY CHANNEL ARMED
// Every channel runs a BPSK(10) memory code. All are staged onto other memory codes
// first, then armed in consecutive writes, twice.
task automatic test_win_all_armed();
  longint start;
  clock_limit = 3_000_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 20);
  for (int slot = 0; slot < 4; slot++) load_random_code(slot, 200 * slot, 1536 + 128 * slot);
  release_input();
  start = period_now() + 400 + 40 * Channels;
  for (int c = 0; c < Channels; c++) begin
    stage_channel(c, bpsk10_config(c % 4, c));
    start_channel(c, start, 29 * c, 32'(c * 'h0F0F_1234));
  end
  wait_period(start + 6000);
  for (int round = 0; round < 2; round++) begin
    for (int c = 0; c < Channels; c++) wr(chan_reg(c, 'h00), 32'((c + round + 1) % 4) | (32'(1) << 8));
    for (int c = 0; c < Channels; c++) wr(chan_reg(c, 'h28), 2);
    run_and_check(80000, 20000);
  end
  final_ring(0);
  check_window_misses();
endtask

`SVR_TEST(win_all_armed)

// WINDOW PATH: SHORT LAST WORD AT THE CODE WRAP
// Two-component memory codes whose last word holds two or three chips (322, 323 and 354
// chips), arm offsets up to 8,191 and code rates from 0.1 to 0.375 chip per sample. Each
// channel runs in software mode on an RF signal of its own code and rate. Every channel is
// stopped after a round and started on the next round's case, so each length meets both
// VE and VL offsets.
typedef struct {
  int          slot;
  logic [31:0] rate;
  int          early_late;
  int          very;
} wrap_case_t;

localparam int WrapLengths[3] = '{322, 323, 354};
localparam int WrapRounds = 2;
localparam int WrapPeriods = 6;  // code periods of the slowest channel in a round

// Signal on a memory code at a code rate of rate / 2^32 chip per sample. The whole 32nds of
// a chip go through chip_ticks and the rest through the code Doppler, with the carrier ratio
// chosen so that the carrier Doppler stays at 1 kHz.
function automatic svr_rf_sat wrap_signal(bit pilot[], bit data[], logic [31:0] rate, longint unsigned sat_seed,
                                          real phase);
  svr_rf_sat sat = add_satellite(0, SVR_RF_L5, sat_seed, 1000.0, 50.0, phase);
  real residual;
  sat.code_length = pilot.size();
  sat.chip_ticks = int'(rate >> 27);
  residual = (real'(rate) / 4294967296.0 - sat.chip_ticks / 32.0) * SampleRate;
  sat.carrier_ratio = residual > 1.0e-3 ? 1000.0 / residual : 1.0e15;
  sat.set_code(SVR_RF_PILOT, pilot);
  sat.set_code(SVR_RF_DATA, data);
  return sat;
endfunction

// A stop whose write spans an epoch has no single outcome, so it waits for the epoch
task automatic stop_between_epochs(int channel);
  longint epoch;
  next_epoch(channel, epoch, 0);
  if (epoch - period_now() < 30) wait_period(epoch + 3);
  wr(chan_reg(channel, 'h28), 4);
endtask

task automatic test_win_code_wrap();
  wrap_case_t cases[WrapRounds][3] = '{
      '{'{0, 32'h3851_EB85, 2048, 7700}, '{1, 32'h1999_999A, 4096, 8191}, '{2, 32'h6000_0000, 8191, 7700}},
      '{'{1, 32'h5000_0000, 8191, 7700}, '{2, 32'h2666_6666, 6000, 8191}, '{0, 32'h451E_B852, 8191, 8191}}};
  bit pilot[3][];
  bit data[3][];
  svr_rf_sat sat[3];
  svr_rf_band rf_band = u_rf.band(0);
  int dumps_wanted = 0;
  int run_samples;
  clock_limit = 1_000_000;
  bring_up();
  if (Channels < 3) begin
    fail("the code wrap test needs three channels");
    return;
  end
  ring_setup(0, 32'h1000_0000, 16);

  // Codes
  for (int slot = 0; slot < 3; slot++) begin
    pilot[slot] = new[WrapLengths[slot]];
    data[slot] = new[WrapLengths[slot]];
    for (int k = 0; k < WrapLengths[slot]; k++) begin
      pilot[slot][k] = 1'($urandom);
      data[slot][k] = 1'($urandom);
    end
    load_memory_code(slot, 40 * slot, pilot[slot], 1'b0, data[slot]);
  end
  release_input();
  wait_clocks(600);

  for (int round = 0; round < WrapRounds; round++) begin
    longint start = period_now() + 400;
    real slowest = 0.0;
    foreach (cases[round][c]) begin
      real period = WrapLengths[cases[round][c].slot] / (real'(cases[round][c].rate) / 4294967296.0);
      if (period > slowest) slowest = period;
    end
    run_samples = int'(slowest * (WrapPeriods + 1));

    // Channels on their signals
    for (int c = 0; c < 3; c++) begin
      wrap_case_t one = cases[round][c];
      chan_cfg_t cfg;
      int chip;
      logic [31:0] frac;
      real phase = real'($urandom_range(WrapLengths[one.slot] * 16 - 1)) / 16.0;
      if (sat[c] != null) rf_band.detach(3 * (round - 1) + c);
      sat[c] = wrap_signal(pilot[one.slot], data[one.slot], one.rate, 64'(seed) * 131 + 64'(3 * round + c), phase);
      cfg = '{slot: one.slot, modulation: 0, band: 0, carr_inc: carrier_word(sat[c].if_hz + sat[c].doppler_hz),
              code_inc: one.rate, early_late: one.early_late, very: one.very, epoch_modulus: 'h0101, loop: 0};
      stage_channel(c, cfg);
      truth_start(sat[c], 0, start, chip, frac);
      start_channel(c, start, chip, frac);
      dumps_wanted += int'(run_samples * (real'(one.rate) / 4294967296.0) / WrapLengths[one.slot]) - 2;
      $display("round %0d channel %0d: %0d chips at %.4f chip per sample, E and L %0d, VE and VL %0d", round, c,
               WrapLengths[one.slot], real'(one.rate) / 4294967296.0, one.early_late, one.very);
    end

    // Several wraps of every channel, then a stop
    run_and_check(3 * (run_samples + 600), 30000);
    for (int c = 0; c < 3; c++) stop_between_epochs(c);
    check_ring(0);
    $display("round %0d: window misses so far %0d", round, int'(u_dut.u_corr.window_misses_o));
  end
  final_ring(0);
  $display("%0d dump records checked, at least %0d wanted", svr_model_checked(), dumps_wanted);
  if (svr_model_checked() < dumps_wanted)
    fail($sformatf("only %0d dump records checked, %0d wanted", svr_model_checked(), dumps_wanted));
  check_window_misses();
endtask

`SVR_TEST(win_code_wrap)

// WINDOW PATH: FIVE-WORD GOLD CODES AT THE CODE WRAP
// Gold codes of 130 and 131 chips on the C/A generators, in both components (slots 0 and 1)
// and in the pilot alone (slots 2 and 3). A code of five words has one word more than the
// window ring holds, so at the wrap the previous pass's word 2 can still be held when a
// late word 1 lands after the entry into word 0 has waited for the latest arm. The Gold
// stream must still be asked for every word in order. Rounds run as in win_code_wrap, and
// the code unit's Gold miss count must stay at zero beside the window miss count.
localparam int GoldWrapLengths[4] = '{131, 130, 131, 130};
localparam bit GoldWrapSingle[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
localparam logic [13:0] GoldWrapG2[4][2] = '{'{14'h155, 14'h2AA}, '{14'h1C7, 14'h0F3}, '{14'h33C, 14'h33C},
                                             '{14'h0B5, 14'h0B5}};
localparam int GoldWrapRounds = 3;
localparam int GoldWrapPeriods = 8;  // code periods of the slowest channel in a round

bit gold_wrap_chips[4][2][];  // pilot and data chips of each slot, 1 meaning -1
int gold_wrap_sat[3];         // RF index of each channel's signal

task automatic load_gold_wrap_slots();
  for (int slot = 0; slot < 4; slot++) begin
    logic [31:0] gold[8];
    int cycle[2];
    gold_generators(GoldWrapG2[slot][0], GoldWrapG2[slot][1], gold);
    write_slot(slot, GoldWrapLengths[slot], GoldWrapSingle[slot], 0, 0, 32'h0001_0000, 32'h0001_0000, gold);
    cycle = '{0, 0};
    for (int k = 0; k < 2; k++) begin
      logic [13:0] taps[2];
      logic [13:0] init[2];
      bit chips[];
      taps = '{gold[4*k][13:0], gold[4*k+2][13:0]};
      init = '{gold[4*k+1][13:0], gold[4*k+3][13:0]};
      gold_chips(GoldWrapLengths[slot], taps, init, cycle, chips);
      gold_wrap_chips[slot][k] = chips;
    end
  end
  foreach (gold_wrap_sat[c]) gold_wrap_sat[c] = -1;
endtask

// The signals of wrap_signal run 1 kHz of carrier Doppler
function automatic chan_cfg_t gold_wrap_config(wrap_case_t one);
  svr_rf_band rf_band = u_rf.band(0);
  return '{slot: one.slot, modulation: 0, band: 0, carr_inc: carrier_word(rf_band.if_hz + 1000.0),
           code_inc: one.rate, early_late: one.early_late, very: one.very, epoch_modulus: 'h0101, loop: 0};
endfunction

function automatic string gold_wrap_text(wrap_case_t one);
  return $sformatf("%0d chips %s at %.4f chip per sample, E and L %0d, VE and VL %0d", GoldWrapLengths[one.slot],
                   GoldWrapSingle[one.slot] ? "single" : "both components", real'(one.rate) / 4294967296.0,
                   one.early_late, one.very);
endfunction

function automatic int gold_wrap_periods(wrap_case_t one, longint samples);
  return int'($floor(real'(samples) * (real'(one.rate) / 4294967296.0) / GoldWrapLengths[one.slot]));
endfunction

function automatic real gold_wrap_slowest(wrap_case_t cases[3]);
  real slowest = 0.0;
  foreach (cases[c]) begin
    real period = GoldWrapLengths[cases[c].slot] / (real'(cases[c].rate) / 4294967296.0);
    if (period > slowest) slowest = period;
  end
  return slowest;
endfunction

// Starts a channel on a case, with an RF signal of the same code and rate in place of its last one
task automatic gold_wrap_start(int channel, wrap_case_t one, longint start);
  svr_rf_band rf_band = u_rf.band(0);
  svr_rf_sat sat;
  int chip;
  logic [31:0] frac;
  real phase = real'($urandom_range(GoldWrapLengths[one.slot] * 16 - 1)) / 16.0;
  if (gold_wrap_sat[channel] >= 0) rf_band.detach(gold_wrap_sat[channel]);
  gold_wrap_sat[channel] = sats.size();
  sat = wrap_signal(gold_wrap_chips[one.slot][0], gold_wrap_chips[one.slot][1], one.rate,
                    64'(seed) * 137 + 64'(gold_wrap_sat[channel]), phase);
  stage_channel(channel, gold_wrap_config(one));
  truth_start(sat, 0, start, chip, frac);
  start_channel(channel, start, chip, frac);
  $display("channel %0d starts at sample %0d on slot %0d: %s", channel, start, one.slot, gold_wrap_text(one));
endtask

task automatic gold_wrap_counts(string when);
  $display("%s: window misses %0d, Gold misses %0d", when, int'(u_dut.u_corr.window_misses_o),
           int'(u_dut.u_code.gold_miss_o));
endtask

task automatic gold_wrap_setup(string name, output bit ready);
  ready = 1'b0;
  bring_up();
  if (Channels < 3) begin
    fail($sformatf("%s needs three channels", name));
    return;
  end
  ring_setup(0, 32'h1000_0000, 16);
  load_gold_wrap_slots();
  release_input();
  wait_clocks(600);
  ready = 1'b1;
endtask

task automatic gold_wrap_verdict(int dumps_wanted);
  final_ring(0);
  $display("%0d dump records checked, at least %0d wanted", svr_model_checked(), dumps_wanted);
  if (svr_model_checked() < dumps_wanted)
    fail($sformatf("only %0d dump records checked, %0d wanted", svr_model_checked(), dumps_wanted));
  check_window_misses();
  check_gold_misses();
endtask

task automatic test_win_gold_wrap();
  wrap_case_t cases[GoldWrapRounds][3] = '{
      '{'{0, 32'h5000_0000, 2048, 8191}, '{1, 32'h4800_0000, 8191, 7400}, '{2, 32'h5000_0000, 4096, 6600}},
      '{'{3, 32'h4CCC_CCCD, 6000, 8191}, '{0, 32'h4000_0000, 8191, 6600}, '{1, 32'h1999_999A, 2048, 8191}},
      '{'{2, 32'h2666_6666, 8191, 7700}, '{3, 32'h5000_0000, 1024, 6600}, '{1, 32'h5000_0000, 4096, 8191}}};
  int dumps_wanted = 0;
  bit ready;
  clock_limit = 1_000_000;
  gold_wrap_setup("the Gold wrap test", ready);
  if (!ready) return;

  for (int round = 0; round < GoldWrapRounds; round++) begin
    longint start = period_now() + 400;
    longint stopping;
    int run_samples = int'(gold_wrap_slowest(cases[round]) * (GoldWrapPeriods + 1));
    for (int c = 0; c < 3; c++) gold_wrap_start(c, cases[round][c], start);
    run_and_check(3 * (run_samples + 600), run_samples + 600);
    stopping = period_now();
    for (int c = 0; c < 3; c++) stop_between_epochs(c);
    check_ring(0);
    gold_wrap_counts($sformatf("round %0d", round));

    // The dry-run epoch gives no dump, and one more is left to the ends of the round
    for (int c = 0; c < 3; c++) dumps_wanted += gold_wrap_periods(cases[round][c], stopping - start) - 2;
  end
  gold_wrap_verdict(dumps_wanted);
endtask

`SVR_TEST(win_gold_wrap)

// WINDOW PATH: SLEWS AND COMMITS ON FIVE-WORD GOLD CODES
// The channels run the codes of win_gold_wrap with host slews on top and commit once each
// into another of them. A slew is written a few samples after an epoch, so that no write
// spans one, and it moves into the remainder at the next epoch, right at a wrap. A slew of
// 24 to 48 chips then steps the code 1/16 chip per sample faster through at least the
// following wrap, and one of -4 to -24 chips halts the code just past the wrap. Each
// commit falls on the epoch after the next. Half of the arms are written 3 samples after
// an epoch and half 8 to 24 samples before one, so that the notice meets the earliest arm
// near the last word.
localparam int GoldSlewRounds = 2;
localparam int GoldSlewsPerPhase = 6;  // two per channel, one forward and one back
localparam int GoldSlewPeriods = 4;    // code periods of the slowest channel after the commits

task automatic gold_wrap_slew(int channel, bit forward);
  longint epoch;
  int chips = forward ? int'($urandom_range(48, 24)) : -int'($urandom_range(24, 4));
  next_epoch(channel, epoch, 20);
  wait_period(epoch + 4 + longint'($urandom_range(20)));
  wr(chan_reg(channel, 'h30), (32'(chips) <<< 20) + 32'($urandom_range(20'hF_FFFF)));
endtask

task automatic test_win_gold_wrap_slew();
  wrap_case_t cases[GoldSlewRounds][2][3] = '{
      '{'{'{0, 32'h5000_0000, 2048, 8191}, '{1, 32'h4000_0000, 8191, 6600}, '{2, 32'h1999_999A, 4096, 7700}},
        '{'{3, 32'h4CCC_CCCD, 4096, 7000}, '{0, 32'h5000_0000, 8191, 8191}, '{1, 32'h5000_0000, 2048, 7400}}},
      '{'{'{3, 32'h5000_0000, 6000, 6600}, '{2, 32'h4CCC_CCCD, 2048, 8191}, '{0, 32'h5000_0000, 8191, 7400}},
        '{'{2, 32'h5000_0000, 1024, 8191}, '{1, 32'h2666_6666, 8191, 6600}, '{3, 32'h4000_0000, 4096, 8191}}}};
  int dumps_wanted = 0;
  bit ready;
  clock_limit = 2_000_000;
  gold_wrap_setup("the Gold wrap slew test", ready);
  if (!ready) return;

  for (int round = 0; round < GoldSlewRounds; round++) begin
    longint start = period_now() + 400;
    longint commit_epoch[3];
    longint last_commit = 0;
    longint stopping;
    int gen;
    int first_gen[3];
    for (int c = 0; c < 3; c++) gold_wrap_start(c, cases[round][0][c], start);
    for (int c = 0; c < 3; c++) begin
      current_gen(c, first_gen[c]);
      set_cmd_gen(c, first_gen[c]);
    end

    // Slews on the first codes
    for (int k = 0; k < GoldSlewsPerPhase; k++) gold_wrap_slew(k % 3, k < 3);
    check_ring(0);

    // Commits
    for (int c = 0; c < 3; c++) begin
      longint epoch;
      bit ahead_of_epoch;
      ahead_of_epoch = (c + round) % 2 == 0;
      stage_channel(c, gold_wrap_config(cases[round][1][c]));
      next_epoch(c, epoch, 40);
      commit_epoch[c] = svr_model_next_epoch(c, epoch + 1);
      wait_period(ahead_of_epoch ? epoch - longint'($urandom_range(24, 8)) : epoch + 3);
      wr(chan_reg(c, 'h28), 2);
      if (commit_epoch[c] > last_commit) last_commit = commit_epoch[c];
      $display("channel %0d armed at sample %0d commits at sample %0d to slot %0d: %s", c, period_now(),
               commit_epoch[c], cases[round][1][c].slot, gold_wrap_text(cases[round][1][c]));
    end
    wait_period(last_commit + 3);
    for (int c = 0; c < 3; c++) begin
      current_gen(c, gen);
      if ((gen & 'hFF) != ((first_gen[c] + 1) & 'hFF))
        fail($sformatf("channel %0d has generation %0d after its commit epoch %0d, %0d before", c, gen,
                       commit_epoch[c], first_gen[c]));
      set_cmd_gen(c, gen);
    end

    // Slews on the committed codes, then a few more wraps
    for (int k = 0; k < GoldSlewsPerPhase; k++) gold_wrap_slew(k % 3, k >= 3);
    run_and_check(3 * int'(gold_wrap_slowest(cases[round][1]) * GoldSlewPeriods),
                  int'(gold_wrap_slowest(cases[round][1]) * GoldSlewPeriods));
    stopping = period_now();
    for (int c = 0; c < 3; c++) stop_between_epochs(c);
    check_ring(0);
    gold_wrap_counts($sformatf("round %0d", round));

    // The dry-run epoch gives no dump, each slew back can cost one, and one more is left to
    // the ends of the round
    for (int c = 0; c < 3; c++)
      dumps_wanted += gold_wrap_periods(cases[round][0][c], commit_epoch[c] - start) +
                      gold_wrap_periods(cases[round][1][c], stopping - commit_epoch[c]) - 4;
  end
  gold_wrap_verdict(dumps_wanted);
endtask

`SVR_TEST(win_gold_wrap_slew)
