// START BURSTS AND RESTART FLOODS
// The three channels of one engine (0 to 2 on a one-engine build, 3 to 5 otherwise) take
// bursts of start notices written as queued writes. Slots 20 to 22 hold 1,023-chip Gold
// codes of the C/A generators in both components. Slots 23 to 31 are drawn from the seed:
// Gold codes of 1,023 chips or of 128 to 1,100 chips in both components, in the pilot
// alone, in one component beside a memory code, and memory codes.
localparam int BurstSlots = 12;
localparam int BurstFirstSlot = 20;
localparam logic [13:0] BurstG2[3][2] = '{'{14'h155, 14'h2AA}, '{14'h1C7, 14'h0F3}, '{14'h33C, 14'h0B5}};
localparam logic [31:0] BurstFastRate = 32'h6000_0000;  // 0.375 chip per sample, the fastest code

typedef struct {
  int length;
  bit single;
  bit pilot_gold;
  bit data_gold;
} burst_code_t;

burst_code_t burst_codes[BurstSlots];

// Channels of the engine under test, by their slot in the engine
bit          burst_live[3];
longint      burst_start_at[3];  // start sample, or the commit epoch of a committed code
logic [31:0] burst_rate[3];
int          burst_length_of[3];

function automatic int burst_base();
  return Engines > 1 ? 3 : 0;
endfunction

function automatic int burst_random_length();
  int length;
  if ($urandom_range(2) == 0) return GoldLength;
  do length = int'($urandom_range(1100, 128)); while (length % 32 == 1);
  return length;
endfunction

function automatic string burst_code_text(int slot);
  burst_code_t code = burst_codes[slot-BurstFirstSlot];
  string pilot = code.pilot_gold ? "Gold" : "memory";
  string data = code.data_gold ? "Gold" : "memory";
  if (code.single) return $sformatf("slot %0d: %0d chips, %s pilot alone", slot, code.length, pilot);
  return $sformatf("slot %0d: %0d chips, %s pilot, %s data", slot, code.length, pilot, data);
endfunction

task automatic load_burst_slots();
  int next_word = 0;
  for (int k = 0; k < BurstSlots; k++) begin
    burst_code_t code;
    logic [31:0] gold[8];
    int first[2];
    int kind = k < 3 ? 0 : (k - 3) % 5;
    code.length = k < 3 ? GoldLength : burst_random_length();
    code.single = kind == 3 || (kind == 4 && $urandom_range(1) == 0);
    code.pilot_gold = kind == 0 || kind == 1 || kind == 3;
    code.data_gold = kind == 0 || kind == 2;
    if (k < 3) gold_generators(BurstG2[k][0], BurstG2[k][1], gold);
    else gold_generators(14'($urandom_range(1023, 1)), 14'($urandom_range(1023, 1)), gold);

    // Memory components
    for (int component = 0; component < 2; component++) begin
      int words = (code.length + 31) / 32;
      first[component] = next_word;
      if ((component == 0 ? code.pilot_gold : code.data_gold) || (component == 1 && code.single)) continue;
      for (int w = 0; w < words; w++) wr(CodeBase + 20'(4 * (next_word + w)), $urandom);
      next_word += words;
    end

    write_slot(BurstFirstSlot + k, code.length, code.single, first[0], first[1],
               code.pilot_gold ? 32'h0001_0000 : '0, code.data_gold ? 32'h0001_0000 : '0, gold);
    burst_codes[k] = code;
    $display("%s", burst_code_text(BurstFirstSlot + k));
  end
endtask

// A slot with Gold codes in both components, other than the one given
function automatic int burst_gold_slot(int other = -1);
  int slots[$];
  foreach (burst_codes[k])
    if (burst_codes[k].pilot_gold && burst_codes[k].data_gold && !burst_codes[k].single &&
        BurstFirstSlot + k != other)
      slots.push_back(BurstFirstSlot + k);
  return slots[$urandom_range(slots.size() - 1)];
endfunction

function automatic logic [31:0] burst_random_rate(logic [31:0] slowest = 32'h2000_0000);
  return 32'($urandom_range(BurstFastRate, slowest));
endfunction

function automatic chan_cfg_t burst_config(int channel, int slot, logic [31:0] rate);
  return '{slot: slot, modulation: int'($urandom_range(3)), band: 0,
           carr_inc: 32'h0131_0000 + 32'(channel * 'h0021_0000), code_inc: rate,
           early_late: int'($urandom_range(4096, 256)), very: int'($urandom_range(8191, 4096)),
           epoch_modulus: 'h0101, loop: 0};
endfunction

function automatic queued_write_t queued(int channel, int offset, logic [31:0] data);
  queued_write_t write;
  write.addr = chan_reg(channel, offset);
  write.data = data;
  write.want = Okay;
  return write;
endfunction

// Stage words and start phase, leaving START_SAMPLE_LO to the burst. The start chip lies
// below every code length of the slots, so a later start can change the slot alone.
task automatic burst_stage(int channel, chan_cfg_t cfg);
  stage_channel(channel, cfg);
  wr(chan_reg(channel, 'h1C), 0);
  wr(chan_reg(channel, 'h20), $urandom_range(127));
  wr(chan_reg(channel, 'h24), $urandom);
endtask

function automatic real burst_epoch_samples(int index);
  return real'(burst_length_of[index]) / (real'(burst_rate[index]) / 4294967296.0);
endfunction

function automatic int burst_periods(int index, longint samples);
  return int'($floor(real'(samples) / burst_epoch_samples(index)));
endfunction

function automatic void burst_note(int index, longint start, int slot, logic [31:0] rate);
  burst_live[index] = 1'b1;
  burst_start_at[index] = start;
  burst_rate[index] = rate;
  burst_length_of[index] = burst_codes[slot-BurstFirstSlot].length;
endfunction

task automatic burst_setup(string name, output bit ready);
  ready = 1'b0;
  bring_up();
  if (Channels < 3) begin
    fail($sformatf("%s needs three channels", name));
    return;
  end
  ring_setup(0, 32'h1000_0000, 18);
  load_burst_slots();
  release_input();
  wait_clocks(600);
  foreach (burst_live[k]) burst_live[k] = 1'b0;
  ready = 1'b1;
endtask

// Runs until every live channel is the given number of epochs past its start, stops them
// and counts the dumps they owe. The dry-run epoch gives no dump, a slew back or the end
// of the run can cost one each.
task automatic burst_settle(int epochs, string when, inout int dumps_wanted);
  int base = burst_base();
  longint last = period_now();
  longint stopping;
  foreach (burst_live[k])
    if (burst_live[k]) begin
      longint end_at = burst_start_at[k] + longint'(burst_epoch_samples(k) * epochs);
      if (end_at > last) last = end_at;
    end
  run_and_check(3 * int'(last - period_now()) + 600, 20000);
  stopping = period_now();
  foreach (burst_live[k])
    if (burst_live[k]) stop_between_epochs(base + k);
  check_ring(0);
  foreach (burst_live[k])
    if (burst_live[k]) begin
      dumps_wanted += burst_periods(k, stopping - burst_start_at[k]) - 3;
      burst_live[k] = 1'b0;
    end
  gold_wrap_counts(when);
endtask

// START BURSTS
// A fixed burst first: three Gold starts, a new START_SAMPLE_LO and a second start of
// channel 1, queued back to back. Then random bursts of 4 to 6 start notices to the engine,
// second and third starts included, on the codes of every slot.
task automatic burst_fixed(inout int dumps_wanted);
  int base = burst_base();
  longint n0, issued, sent_at;
  longint start[3];
  queued_write_t writes[$];
  logic [1:0] resps[$];
  for (int c = 0; c < 3; c++) begin
    chan_cfg_t cfg = burst_config(base + c, BurstFirstSlot + c, Bpsk10Rate - 32'(c * 97));
    cfg.modulation = 1;
    burst_stage(base + c, cfg);
  end
  n0 = period_now();
  for (int c = 0; c < 3; c++) begin
    start[c] = n0 + 700 + 40 * c;
    wr(chan_reg(base + c, 'h18), start[c][31:0]);
  end
  start[1] = n0 + 170;
  writes = '{queued(base, 'h28, 1), queued(base + 1, 'h28, 1), queued(base + 2, 'h28, 1),
             queued(base + 1, 'h18, start[1][31:0]), queued(base + 1, 'h28, 1)};
  issued = longint'(clocks);
  sent_at = period_now();
  write_batch(writes, resps);
  $display("fixed burst: n0 %0d, starts at %0d, %0d and %0d, five queued writes from sample %0d answered in %0d clocks",
           n0, start[0], start[1], start[2], sent_at, longint'(clocks) - issued);
  for (int c = 0; c < 3; c++) burst_note(c, start[c], BurstFirstSlot + c, Bpsk10Rate - 32'(c * 97));
  burst_settle(5, "fixed burst", dumps_wanted);
endtask

// Start samples of a round. Far starts wait 170 to 900 samples, so their words are held
// for a while. Near starts lie a few samples past the least lead from the latest sample in
// which their CONTROL write can be taken, so their words are released at once. Shared starts
// put the last start of every channel on one sample, which releases all their words
// together. A start that a later one replaces is always far, and at least 250 samples out,
// so the replacing write finds it more than StartLead ahead.
localparam int BurstFar = 0;
localparam int BurstNear = 1;
localparam int BurstShared = 2;
localparam string BurstLeadText[3] = '{"far", "near", "shared"};

// Latest sample of the response to write k of a batch begun in sample n, from the response
// times seen: a Gold CONTROL write within 8 samples, any other write within 4
function automatic longint burst_answer_bound(longint n, queued_write_t writes[$], int k);
  longint bound = n + 8;
  for (int j = 0; j <= k; j++) bound += writes[j].addr[7:0] == 8'h28 ? 8 : 4;
  return bound;
endfunction

task automatic burst_round(int round, inout int dumps_wanted);
  int base = burst_base();
  int notices = int'($urandom_range(6, 4));
  int restarts = int'($urandom_range(notices - 2, notices > 4 ? notices - 3 : 1));
  int firsts = notices - restarts;
  int lead = int'($urandom_range(BurstShared));
  int order[$] = '{0, 1, 2};
  int slot_of[3];
  bit tail[$];  // kinds in order, 1 for a first start
  int who[$];   // channel of each start
  int sample_at[$];  // index of each start's START_SAMPLE_LO write
  int started[$];
  int next_first = 0;
  longint n, issued, shared;
  queued_write_t writes[$];
  logic [1:0] resps[$];
  string text;
  order.shuffle();

  // First starts, staged ahead of the burst
  for (int k = 0; k < firsts; k++) begin
    int c = order[k];
    chan_cfg_t cfg;
    slot_of[c] = BurstFirstSlot + int'($urandom_range(BurstSlots - 1));
    cfg = burst_config(base + c, slot_of[c], burst_random_rate());
    burst_stage(base + c, cfg);
    burst_rate[c] = cfg.code_inc;
  end

  // A first start leads, and every restart goes to a channel started before it
  for (int k = 1; k < firsts; k++) tail.push_back(1'b1);
  for (int k = 0; k < restarts; k++) tail.push_back(1'b0);
  tail.shuffle();
  tail.push_front(1'b1);
  foreach (tail[k]) begin
    int c;
    if (tail[k]) begin
      c = order[next_first++];
      started.push_back(c);
      text = {text, $sformatf(" %0d", base + c)};
    end else begin
      c = started[$urandom_range(started.size() - 1)];
      if ($urandom_range(2) == 0) begin
        slot_of[c] = BurstFirstSlot + int'($urandom_range(BurstSlots - 1));
        writes.push_back(queued(base + c, 'h00, 32'(slot_of[c]) | (32'($urandom_range(3)) << 8)));
      end
      text = {text, $sformatf(" %0d again", base + c)};
    end
    who.push_back(c);
    sample_at.push_back(writes.size());
    writes.push_back(queued(base + c, 'h18, 0));
    writes.push_back(queued(base + c, 'h28, 1));
  end

  // Start samples
  n = period_now();
  shared = burst_answer_bound(n, writes, writes.size() - 1) + StartLead + longint'($urandom_range(12));
  foreach (who[k]) begin
    int c = who[k];
    bit replaced = 1'b0;
    for (int j = k + 1; j < who.size(); j++) if (who[j] == c) replaced = 1'b1;
    if (replaced) burst_start_at[c] = n + longint'($urandom_range(900, 250));
    else if (lead == BurstNear)
      burst_start_at[c] = burst_answer_bound(n, writes, sample_at[k] + 1) + StartLead + longint'($urandom_range(12));
    else if (lead == BurstShared) burst_start_at[c] = shared;
    else burst_start_at[c] = n + longint'($urandom_range(900, 170));
    writes[sample_at[k]].data = burst_start_at[c][31:0];
  end

  issued = longint'(clocks);
  write_batch(writes, resps);
  $display("round %0d: %0d %s start notices in %0d queued writes from sample %0d answered in %0d clocks, channels%s",
           round, notices, BurstLeadText[lead], writes.size(), n, longint'(clocks) - issued, text);
  foreach (started[k]) begin
    int c = started[k];
    burst_note(c, burst_start_at[c], slot_of[c], burst_rate[c]);
    $display("  channel %0d starts at sample %0d on %s at %.4f chip per sample", base + c, burst_start_at[c],
             burst_code_text(slot_of[c]), real'(burst_rate[c]) / 4294967296.0);
  end
  burst_settle(4, $sformatf("round %0d", round), dumps_wanted);
endtask

task automatic test_burst_starts();
  int rounds = Engines > 1 ? 3 : 12;
  int dumps_wanted = 0;
  bit ready;
  void'($value$plusargs("rounds=%d", rounds));
  clock_limit = 64'(rounds) * 500_000 + 800_000;
  burst_setup("the start burst test", ready);
  if (!ready) return;
  burst_fixed(dumps_wanted);
  for (int round = 0; round < rounds; round++) burst_round(round, dumps_wanted);
  gold_wrap_verdict(dumps_wanted);
endtask

`SVR_TEST(burst_starts)

// ARM INSIDE A START BURST
// One channel tracks a two-component Gold code with host slews forward and back. A forward
// slew is still pending when a queued burst starts the other two channels of the engine,
// starts each of them again and arms the tracking channel onto another Gold code. The burst
// comes right after an epoch, 300 to 500 samples before one, or 8 to 24 samples before
// one, so the commit falls on that epoch or the next. The slew is dropped by a commit at
// the next epoch and runs otherwise. Two more slews follow on the new code.
localparam int ArmTrackVariants = 3;

task automatic arm_track_round(int round, int variant, logic [31:0] rate, inout int dumps_wanted);
  int base = burst_base();
  int track = round % 3;
  int others[2];
  int first_gen, gen, arm_at, old_slot, new_slot;
  longint start, epoch, commit_epoch, issued, n;
  chan_cfg_t cfg;
  queued_write_t writes[$];
  logic [1:0] resps[$];
  int before_commit;
  others = '{(track + 1) % 3, (track + 2) % 3};

  // Tracking channel
  old_slot = burst_gold_slot();
  cfg = burst_config(base + track, old_slot, rate);
  burst_stage(base + track, cfg);
  start = period_now() + 300;
  wr(chan_reg(base + track, 'h18), start[31:0]);
  wr(chan_reg(base + track, 'h28), 1);
  $display("round %0d: channel %0d tracks %s at %.4f chip per sample", round, base + track,
           burst_code_text(old_slot), real'(rate) / 4294967296.0);
  burst_note(track, start, old_slot, rate);
  next_epoch(base + track, epoch, 20);
  current_gen(base + track, first_gen);
  set_cmd_gen(base + track, first_gen);
  gold_wrap_slew(base + track, 1'b1);
  gold_wrap_slew(base + track, 1'b0);

  // The other two and the new code of the tracking channel, staged ahead
  for (int k = 0; k < 2; k++) begin
    int slot = burst_gold_slot();
    chan_cfg_t other = burst_config(base + others[k], slot, burst_random_rate());
    burst_stage(base + others[k], other);
    burst_rate[others[k]] = other.code_inc;
    burst_length_of[others[k]] = burst_codes[slot-BurstFirstSlot].length;
  end
  new_slot = burst_gold_slot(old_slot);
  wr(chan_reg(base + track, 'h00), 32'(new_slot) | (32'(cfg.modulation) << 8));

  // Pending slew, then the burst placed against the next epoch
  gold_wrap_slew(base + track, 1'b1);
  if (variant != 0) begin
    next_epoch(base + track, epoch, variant == 1 ? 520 : 40);
    wait_period(variant == 1 ? epoch - longint'($urandom_range(500, 300)) : epoch - longint'($urandom_range(24, 8)));
  end
  n = period_now();
  arm_at = int'($urandom_range(4, 1));
  for (int k = 0; k < 4; k++) begin
    int c = others[k%2];
    if (k == arm_at) writes.push_back(queued(base + track, 'h28, 2));
    burst_start_at[c] = n + longint'($urandom_range(700, 170));
    writes.push_back(queued(base + c, 'h18, burst_start_at[c][31:0]));
    writes.push_back(queued(base + c, 'h28, 1));
  end
  if (arm_at > 3) writes.push_back(queued(base + track, 'h28, 2));
  issued = longint'(clocks);
  write_batch(writes, resps);
  $display("round %0d: burst of %0d queued writes from sample %0d answered in %0d clocks, arm after %0d starts",
           round, writes.size(), n, longint'(clocks) - issued, arm_at);
  for (int k = 0; k < 2; k++) begin
    burst_live[others[k]] = 1'b1;
    $display("  channel %0d starts at sample %0d", base + others[k], burst_start_at[others[k]]);
  end

  // Commit at the epoch the variant aims at
  next_epoch(base + track, commit_epoch, 0);
  if (variant == 2) commit_epoch = svr_model_next_epoch(base + track, epoch + 1);
  else if (variant == 1) commit_epoch = epoch;
  $display("round %0d: channel %0d commits to %s at sample %0d", round, base + track, burst_code_text(new_slot),
           commit_epoch);
  wait_period(commit_epoch + 3);
  current_gen(base + track, gen);
  if ((gen & 'hFF) != ((first_gen + 1) & 'hFF))
    fail($sformatf("channel %0d has generation %0d after its commit epoch %0d, %0d before", base + track, gen,
                   commit_epoch, first_gen));
  set_cmd_gen(base + track, gen);
  before_commit = burst_periods(track, commit_epoch - start) - 2;
  burst_note(track, commit_epoch, new_slot, rate);

  // Slews on the new code, then the others run on
  gold_wrap_slew(base + track, 1'b1);
  gold_wrap_slew(base + track, 1'b0);
  check_ring(0);
  dumps_wanted += before_commit;
  burst_settle(4, $sformatf("round %0d", round), dumps_wanted);
endtask

task automatic test_burst_arm_track();
  int rounds = 3;
  int variants[$] = '{0, 1, 2};
  int dumps_wanted = 0;
  bit ready;
  void'($value$plusargs("rounds=%d", rounds));
  clock_limit = 64'(rounds) * 600_000 + 600_000;
  burst_setup("the arm burst test", ready);
  if (!ready) return;
  variants.shuffle();
  for (int round = 0; round < rounds; round++)
    arm_track_round(round, variants[round%ArmTrackVariants], round % 2 == 0 ? BurstFastRate : Bpsk10Rate,
                    dumps_wanted);
  gold_wrap_verdict(dumps_wanted);
endtask

`SVR_TEST(burst_arm_track)

// RESTART FLOOD
// The third channel of the engine tracks a two-component Gold code at 0.375 chip per
// sample with host slews, while the other two are started again every time the port
// answers, for at least 6,000 clocks and until two more slews of the tracking channel have
// been written. Their start sample lies beyond the flood, so no start is refused. The last
// starts then load and run.
localparam int FloodClocks = 6000;

task automatic test_restart_flood();
  int base = burst_base();
  int dumps_wanted = 0;
  int restarts[2] = '{0, 0};
  int slews = 0;
  int first_gen;
  int slot_of[3];
  longint start, epoch, flood_end, begun, later;
  longint slew_at[2];
  chan_cfg_t cfg;
  bit ready;
  clock_limit = 1_500_000;
  burst_setup("the restart flood test", ready);
  if (!ready) return;

  // Tracking channel
  slot_of[2] = burst_gold_slot();
  cfg = burst_config(base + 2, slot_of[2], BurstFastRate);
  burst_stage(base + 2, cfg);
  start = period_now() + 300;
  wr(chan_reg(base + 2, 'h18), start[31:0]);
  wr(chan_reg(base + 2, 'h28), 1);
  $display("channel %0d tracks %s at 0.375 chip per sample", base + 2, burst_code_text(slot_of[2]));
  burst_note(2, start, slot_of[2], BurstFastRate);
  next_epoch(base + 2, epoch, 20);
  current_gen(base + 2, first_gen);
  set_cmd_gen(base + 2, first_gen);
  gold_wrap_slew(base + 2, 1'b1);
  gold_wrap_slew(base + 2, 1'b0);

  // Restarted channels
  for (int c = 0; c < 2; c++) begin
    slot_of[c] = burst_gold_slot();
    cfg = burst_config(base + c, slot_of[c], burst_random_rate(32'h4000_0000));
    burst_stage(base + c, cfg);
    burst_rate[c] = cfg.code_inc;
  end

  // Slews during the flood, each a few samples after one of the next two epochs
  next_epoch(base + 2, epoch, 40);
  later = svr_model_next_epoch(base + 2, epoch + 1);
  slew_at = '{epoch + 4 + longint'($urandom_range(20)), later + 4 + longint'($urandom_range(20))};
  flood_end = longint'(clocks) + FloodClocks + longint'($urandom_range(3000));
  if (flood_end < longint'(clocks) + 3 * (slew_at[1] + 40 - period_now()))
    flood_end = longint'(clocks) + 3 * (slew_at[1] + 40 - period_now());
  start = period_now() + (flood_end - longint'(clocks)) / 3 + 300;
  for (int c = 0; c < 2; c++) wr(chan_reg(base + c, 'h18), start[31:0]);

  // Flood
  begun = longint'(clocks);
  while (longint'(clocks) < flood_end) begin
    int c;
    if (slews < 2 && period_now() >= slew_at[slews]) begin
      int chips = slews == 0 ? int'($urandom_range(48, 24)) : -int'($urandom_range(24, 4));
      wr(chan_reg(base + 2, 'h30), (32'(chips) <<< 20) + 32'($urandom_range(20'hF_FFFF)));
      slews++;
      continue;
    end
    c = int'($urandom_range(1));
    wr(chan_reg(base + c, 'h28), 1);
    restarts[c]++;
  end
  $display("flood: %0d and %0d starts of channels %0d and %0d in %0d clocks, %0d slews of channel %0d", restarts[0],
           restarts[1], base, base + 1, longint'(clocks) - begun, slews, base + 2);
  gold_wrap_counts("flood");
  if (slews != 2) fail($sformatf("%0d slews written during the flood, 2 planned", slews));

  // The last starts load and run
  for (int c = 0; c < 2; c++) begin
    burst_note(c, start, slot_of[c], burst_rate[c]);
    $display("channel %0d starts at sample %0d on %s at %.4f chip per sample", base + c, start,
             burst_code_text(slot_of[c]), real'(burst_rate[c]) / 4294967296.0);
  end
  burst_settle(4, "after the flood", dumps_wanted);
  gold_wrap_verdict(dumps_wanted);
endtask

`SVR_TEST(restart_flood)
