// BIT SYNC, SECONDARY SYNC AND EXTENDED INTEGRATION
localparam logic [31:0] LoopFourQuadrant = 32'h2;

function automatic logic [31:0] sync_set_word(int set);
  return 32'(set) << 4;
endfunction

// Lock settings set: sync mode, block length and the bit and secondary rules. The
// detector words keep their reset values.
task automatic write_lock_set(int set, int mode, int block_len, int cn0_offset = 7680, int bit_count = 6,
                              int bit_other = 3, int bit_limit = 64, int sec_slot = 0, int sec_min = 20);
  logic [19:0] base = LockSetBase + 20'(set * 'h40);
  wr(base + 'h00, 32'(mode) << 4);
  wr(base + 'h10, 32'h08 | (32'(block_len) << 8));
  wr(base + 'h14, 32'(cn0_offset));
  wr(base + 'h18, 32'(bit_count) | (32'(bit_other) << 8) | (32'(bit_limit) << 16));
  wr(base + 'h1C, 32'(sec_slot) | (32'(sec_min) << 16));
endtask

// Secondary chips of a slot component and its length in the slot table
task automatic load_secondary(int slot, int component, bit chips[]);
  logic [19:0] base = 20'h0_6000 + 20'(slot * 'h20 + component * 'h10);
  for (int w = 0; w < 4; w++) begin
    logic [31:0] value = '0;
    for (int k = 0; k < 32; k++) if (32 * w + k < chips.size()) value[k] = chips[32*w+k];
    wr(base + 20'(4 * w), value);
  end
  wr(SlotBase + 20'(slot * 'h40 + (component == 0 ? 'h04 : 'h08)), 32'(chips.size()));
endtask

// Starts a channel on the truth of a satellite with its own modulation, arms and epoch moduli
task automatic sync_start(int channel, svr_rf_sat sat, int slot, longint start, int modulation, int early_late,
                          int very, int epoch_modulus, logic [31:0] loops, int band = 0);
  chan_cfg_t cfg = bpsk1_config(sat, slot, band);
  int chip;
  logic [31:0] frac;
  cfg.modulation = modulation;
  cfg.early_late = early_late;
  cfg.very = very;
  cfg.epoch_modulus = epoch_modulus;
  cfg.loop = loops;
  stage_channel(channel, cfg);
  truth_start(sat, band, start, chip, frac);
  start_channel(channel, start, chip, frac);
  truth_sat[channel] = sat;
  truth_band[channel] = band;
endtask

// Moves the satellite's epoch count so that the epoch in progress at the start sample
// has the given index modulo the secondary length. Blocks start at index 0, so this
// brings index 0 a few dumps after the earliest sync, on dump L + 1, which covers the
// index after it.
function automatic void place_secondary(svr_rf_sat sat, int band, longint start, int length, int index);
  longint first = sat.code_epoch(start + 1 - longint'(DfeLatency) + rf_offset[band]);
  sat.epoch0 += longint'((length + index - int'(first % longint'(length))) % length);
  sat.commit();
endfunction

// RECORD SCAN
// The dump records of one channel are read back from the ring after every check and
// held to the epoch truth of its satellite. The model has already compared each word.
int sync_channel = 0;
svr_rf_sat sync_sat;
int sync_band = 0;
int sync_modulus = 20;          // M of the sync mode
int sync_block = 1;             // BLOCK_LEN
int sync_plain_set = 1;         // coefficient set before sync
int sync_ext_set = 2;           // SYNC_SET
bit sync_secondary = 1'b0;
bit sync_four = 1'b0;           // four-quadrant discriminators expected after sync
bit sync_truth = 1'b1;          // every declared sync must sit on the truth
int sync_gen = -1;              // generation under test, -1 for any
logic [31:0] sync_next_record;

longint sync_declared = -1;     // sample of the dump that declared sync
int sync_declared_index = -1;
int sync_declared_truth = -1;
int sync_dumps = 0;
int sync_synced_dumps = 0;
int sync_full_blocks = 0;
int sync_wrong_index = 0;
int sync_wiped_negative = 0;
bit sync_open = 1'b0;
int sync_open_count = 0;
bit sync_run = 1'b0;
real sync_magnitude = 0.0;      // sum of single-epoch |P I| in the open block
int sync_later_unsynced = 0;    // dumps without sync after it was declared
int sync_other_gen = 0;

function automatic int sync_truth_index(longint sample);
  longint rf_index = sample - DfeLatency + rf_offset[sync_band];
  longint half = longint'(sync_sat.code_length) * 16 / sync_sat.chip_ticks;
  longint epoch = sync_sat.code_epoch(rf_index - half);
  return int'(epoch % longint'(sync_modulus));
endfunction

function automatic void sync_dump(int words[32]);
  longint sample = longint'(unsigned'(words[2])) | (longint'(words[3] & 'hFFFF) << 32);
  bit bit_sync = words[0][26];
  bit sec_sync = words[0][27];
  bit ran = words[0][29];
  bit four = words[22][21];
  bit ext = words[22][23];
  bit block_end = words[22][24];
  bit sec_chip = words[22][25];
  bit stale = words[22][27];
  int set_in_use = (words[22] >> 28) & 3;
  int index = words[27] & 'hFF;
  int count = (words[27] >> 8) & 'hFF;
  int primary = (words[3] >> 16) & 'hFF;
  int truth = sync_truth_index(sample);
  int prompt = words[9];
  real value;
  bit want_end;
  int want_count;

  if (stale) return;
  if (sync_gen >= 0 && ((words[0] >> 12) & 'hFF) != sync_gen) begin
    sync_other_gen++;
    return;
  end
  sync_dumps++;

  // Declaration
  if (bit_sync && sync_declared < 0) begin
    sync_declared = sample;
    sync_declared_index = index;
    sync_declared_truth = truth;
    $display("sync declared at sample %0d: epoch index %0d, truth %0d", sample, index, truth);
    if (!sync_secondary && index != 0) fail($sformatf("bit sync declared with epoch index %0d", index));
  end
  if (sync_declared >= 0 && !bit_sync) sync_later_unsynced++;
  if (sec_sync != (sync_secondary && bit_sync))
    fail($sformatf("dump at sample %0d: secondary sync %0b with bit sync %0b", sample, sec_sync, bit_sync));

  // Index, coefficient set and discriminator form
  if (ext != bit_sync) fail($sformatf("dump at sample %0d: ext %0b with sync %0b", sample, ext, bit_sync));
  if (set_in_use != (ext ? sync_ext_set : sync_plain_set))
    fail($sformatf("dump at sample %0d: coefficient set %0d in use", sample, set_in_use));
  if (four != (ext && sync_four))
    fail($sformatf("dump at sample %0d: four-quadrant flag %0b", sample, four));
  if (!bit_sync) begin
    if (index != 0 || count != 1 || !block_end || !ran)
      fail($sformatf("dump at sample %0d before sync: index %0d, n %0d, block end %0b, filters %0b", sample,
                     index, count, block_end, ran));
    return;
  end
  sync_synced_dumps++;
  if (index != truth) begin
    sync_wrong_index++;
    if (sync_truth)
      fail($sformatf("dump at sample %0d: epoch index %0d, truth %0d", sample, index, truth));
  end
  if (sample != sync_declared && primary != (index + 1) % sync_modulus)
    fail($sformatf("dump at sample %0d: primary count %0d after epoch index %0d", sample, primary, index));

  // Block framing
  if (index == 0) sync_run = 1'b1;
  want_end = !sync_run || (index + 1) % sync_block == 0 || index + 1 == sync_modulus;
  want_count = sync_open ? sync_open_count + 1 : 1;
  if (block_end != want_end || count != want_count || ran != block_end)
    fail($sformatf("dump at sample %0d index %0d: block end %0b, n %0d, filters %0b, expected %0b and %0d",
                   sample, index, block_end, count, ran, want_end, want_count));

  // Coherent sum, wiped by the secondary chip
  value = sec_chip ? -real'(prompt) : real'(prompt);
  if (sync_secondary && value < 0) sync_wiped_negative++;
  sync_magnitude += value < 0 ? -value : value;
  if (block_end) begin
    real sum = real'(words[28]);
    if (sync_truth && (sync_secondary ? sum < 0.7 * sync_magnitude : (sum < 0 ? -sum : sum) < 0.7 * sync_magnitude))
      fail($sformatf("block ending at sample %0d: P I sum %0.f over %0d epochs of |P I| %0.f", sample, sum,
                     count, sync_magnitude));
    if (count == sync_block) sync_full_blocks++;
    sync_magnitude = 0.0;
  end
  sync_open = !block_end;
  sync_open_count = count;
endfunction

function automatic void sync_reset_scan();
  sync_declared = -1;
  sync_declared_index = -1;
  sync_declared_truth = -1;
  sync_dumps = 0;
  sync_synced_dumps = 0;
  sync_full_blocks = 0;
  sync_wrong_index = 0;
  sync_wiped_negative = 0;
  sync_open = 1'b0;
  sync_open_count = 0;
  sync_run = 1'b0;
  sync_magnitude = 0.0;
  sync_later_unsynced = 0;
endfunction

function automatic void sync_scan();
  for (logic [31:0] index = sync_next_record; index != ring_checked[0]; index++) begin
    int words[32];
    read_record(0, index, words);
    if ((words[0] & 'hF) == 1 && ((words[0] >> 4) & 'hFF) == sync_channel) sync_dump(words);
  end
  sync_next_record = ring_checked[0];
endfunction

task automatic sync_run_for(int clocks_total, int step = 49104);
  for (int done = 0; done < clocks_total; done += step) begin
    wait_clocks(step);
    check_ring(0);
    sync_scan();
  end
endtask

task automatic sync_wait_declared(int limit_clocks, int step = 24552);
  for (int done = 0; done < limit_clocks && sync_declared < 0; done += step) begin
    wait_clocks(step);
    check_ring(0);
    sync_scan();
  end
endtask

task automatic sync_status(bit want_bit, bit want_sec);
  logic [31:0] status;
  rd(chan_reg(sync_channel, 'h2C), status);
  if (status[19] !== want_bit || status[20] !== want_sec)
    fail($sformatf("STATUS[20:19] %0b%0b, expected %0b%0b", status[20], status[19], want_sec, want_bit));
endtask

// Data bit changes between bits first_bit and last_bit, by the RF model's own draw
function automatic int data_transitions(svr_rf_sat sat, int first_bit, int last_bit);
  int count = 0;
  for (int k = first_bit; k < last_bit; k++)
    if (sat.data_sign_at(longint'(20 * k)) != sat.data_sign_at(longint'(20 * (k + 1)))) count++;
  return count;
endfunction

// Draws L1 C/A satellites from the seed on until one whose bits change at every edge from
// the first bit to the last, so the bit count of the sync rule is reached in few bits.
function automatic svr_rf_sat busy_satellite(longint unsigned base, int first_bit, int last_bit, real doppler,
                                             real cn0, real phase0);
  longint unsigned pick = base;
  for (int k = 0; k < 4000; k++) begin
    svr_rf_sat probe = new(SVR_RF_L1CA, base + longint'(k));
    if (data_transitions(probe, first_bit, last_bit) == last_bit - first_bit) begin
      pick = base + longint'(k);
      break;
    end
  end
  $display("satellite seed %0d", pick);
  return add_satellite(0, SVR_RF_L1CA, pick, doppler, cn0, phase0);
endfunction

// L1 C/A BIT SYNC
// An L1 C/A channel at 45 dB-Hz with hardware loops and random data bits finds the bit edge
// with three transitions in one bin and at most one in any other. From the sync the loops
// run on blocks of 10 ms in set 2, each block inside one data bit.
task automatic test_sync_bit_l1();
  longint start;
  clock_limit = 19_000_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  sync_next_record = ring_checked[0];
  sync_sat = busy_satellite(64'(seed) * 1000 + 17, 1, 8, 1234.5, 45.0, 100.25);
  load_satellite_code(sync_sat, 0, 0);
  write_loop_set(1, 1.0e-3, 40.0, 20.0, 10.0, BpskErrorLsb, L1AidRatio, sync_set_word(2));
  write_loop_set(2, 10.0e-3, 12.0, 2.0, 2.0, BpskErrorLsb, L1AidRatio, sync_set_word(2) | LoopFourQuadrant);
  write_lock_set(1, 1, 10, 7680, 3, 1, 64);
  sync_modulus = 20;
  sync_block = 10;
  sync_four = 1'b0;
  release_input();
  wait_clocks(600);
  start = period_now() + 400;
  truth_limit = 0.3;
  sync_start(0, sync_sat, 0, start, 0, 2048, 3072, 'h0114, loop_word(1'b1, 1, 1));
  sync_status(1'b0, 1'b0);
  sync_wait_declared(125 * 98208);
  if (sync_declared < 0) begin
    fail("no bit sync within 125 ms");
  end else begin
    if (sync_declared_truth != 0) fail($sformatf("bit edge found at truth index %0d", sync_declared_truth));
    sync_run_for(45 * 98208);
    sync_status(1'b1, 1'b0);
  end
  final_ring(0);
  sync_scan();
  check_prompt_power(0);
  $display("bit sync after %.1f ms, %0d dumps, %0d synced, %0d full blocks", (sync_declared - start) / 32736.0,
           sync_dumps, sync_synced_dumps, sync_full_blocks);
  if (sync_full_blocks < 3) fail($sformatf("only %0d blocks of 10 epochs", sync_full_blocks));
  if (sync_later_unsynced != 0) fail($sformatf("%0d dumps without sync after the sync", sync_later_unsynced));
endtask

`SVR_TEST(sync_bit_l1)

// FALSE BIT SYNC
// At 30 dB-Hz with a rule of one transition and none elsewhere, a noise transition declares
// a bit edge away from the truth. The sync holds until firmware arms a commit to lock set 0,
// whose reseed clears it.
task automatic test_sync_bit_false();
  longint start;
  logic [31:0] carr, code;
  chan_cfg_t cfg;
  int gen;
  clock_limit = 14_000_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  sync_next_record = ring_checked[0];
  sync_sat = add_satellite(0, SVR_RF_L1CA, 64'(seed) * 1000 + 3, -2210.0, 30.0, 612.75);
  load_satellite_code(sync_sat, 0, 0);
  write_loop_set(1, 1.0e-3, 15.0, 10.0, 2.0, BpskErrorLsb, L1AidRatio, sync_set_word(2));
  write_loop_set(2, 10.0e-3, 8.0, 1.0, 1.0, BpskErrorLsb, L1AidRatio, sync_set_word(2));
  write_lock_set(1, 1, 10, 7680, 1, 0, 64);
  sync_modulus = 20;
  sync_block = 10;
  sync_truth = 1'b0;
  release_input();
  wait_clocks(600);
  start = period_now() + 400;
  truth_limit = 0.5;
  sync_start(0, sync_sat, 0, start, 0, 2048, 3072, 'h0114, loop_word(1'b1, 1, 1));
  sync_wait_declared(40 * 98208);
  if (sync_declared < 0) begin
    fail("no bit sync within 40 ms");
    final_ring(0);
    return;
  end
  if (sync_declared_truth == 0) fail("the first sync fell on the true bit edge, so the case is not shown");

  // The false edge holds
  sync_run_for(30 * 98208);
  sync_status(1'b1, 1'b0);
  if (sync_wrong_index == 0) fail("no dump on a false epoch index");
  if (sync_later_unsynced != 0) fail($sformatf("%0d dumps lost the false sync", sync_later_unsynced));
  $display("false sync at sample %0d on truth index %0d, held over %0d dumps", sync_declared,
           sync_declared_truth, sync_synced_dumps);

  // A commit to lock set 0 reseeds the channel
  current_gen(0, gen);
  rd(chan_reg(0, 'h88), carr);
  rd(chan_reg(0, 'h8C), code);
  cfg = bpsk1_config(sync_sat, 0);
  cfg.carr_inc = carr;
  cfg.code_inc = code;
  cfg.epoch_modulus = 'h0114;
  cfg.loop = loop_word(1'b1, 1, 0);
  stage_channel(0, cfg);
  wr(chan_reg(0, 'h28), 2);
  sync_gen = (gen + 1) & 'hFF;
  sync_run_for(5 * 98208);
  sync_reset_scan();
  sync_run_for(20 * 98208);
  sync_status(1'b0, 1'b0);
  final_ring(0);
  sync_scan();
  if (sync_dumps < 15) fail($sformatf("only %0d dumps after the commit", sync_dumps));
  if (sync_declared >= 0) fail("sync declared again in lock set 0");
endtask

`SVR_TEST(sync_bit_false)

// E1-C SECONDARY SYNC
// An E1 channel at 45 dB-Hz on CBOC(-) with hardware loops finds the rotation of the
// 25-chip pilot secondary code. From the sync the loops run on 20 ms blocks in set 2 with
// four-quadrant discriminators, and every pilot prompt is wiped by its secondary chip.
// The primary codes sit in slot 4 and the pilot secondary code in sec_slot.
task automatic sec_e1_scene(int sec_slot, output longint start);
  bit chips[];
  bit data_chips[];
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  sync_next_record = ring_checked[0];
  sync_sat = add_satellite(0, SVR_RF_E1, 64'(seed) * 1000 + 5, 1830.0, 45.0, 2011.3);
  chips = sync_sat.pilot_code;
  data_chips = sync_sat.data_code;
  load_memory_code(4, 100, chips, 1'b0, data_chips);
  chips = sync_sat.pilot_secondary;
  load_secondary(sec_slot, 0, chips);
  write_loop_set(1, 4.0e-3, 15.0, 8.0, 4.0, BpskErrorLsb / 3.0, L1AidRatio, sync_set_word(2));
  write_loop_set(2, 20.0e-3, 8.0, 1.0, 1.0, BpskErrorLsb / 3.0, L1AidRatio, sync_set_word(2) | LoopFourQuadrant);
  write_lock_set(1, 2, 5, 6139, 6, 3, 64, sec_slot, 20);
  sync_modulus = 25;
  sync_block = 5;
  sync_secondary = 1'b1;
  sync_four = 1'b1;
  start = period_now() + 3000;
  place_secondary(sync_sat, 0, start, 25, 20);
endtask

task automatic sec_e1_start(longint start);
  release_input();
  truth_limit = 0.2;
  sync_start(0, sync_sat, 4, start, 3, 614, 2048, 'h0119, loop_word(1'b1, 1, 1));
endtask

function automatic void sec_e1_verdict(longint start, int blocks);
  $display("secondary sync after %.1f ms, %0d dumps, %0d synced, %0d full blocks, %0d wiped prompts negative",
           (sync_declared - start) / 32736.0, sync_dumps, sync_synced_dumps, sync_full_blocks, sync_wiped_negative);
  if (sync_full_blocks < blocks) fail($sformatf("only %0d blocks of 5 epochs", sync_full_blocks));
  if (sync_wiped_negative != 0) fail($sformatf("%0d wiped pilot prompts are negative", sync_wiped_negative));
  if (sync_later_unsynced != 0) fail($sformatf("%0d dumps without sync after the sync", sync_later_unsynced));
endfunction

task automatic test_sync_sec_e1();
  longint start;
  clock_limit = 22_000_000;
  sec_e1_scene(4, start);
  sec_e1_start(start);
  sync_wait_declared(150 * 98208, 4 * 98208);
  if (sync_declared < 0) begin
    fail("no secondary sync within 150 ms");
  end else begin
    sync_run_for(60 * 98208, 4 * 98208);
    sync_status(1'b1, 1'b1);
  end
  final_ring(0);
  sync_scan();
  check_prompt_power(0);
  sec_e1_verdict(start, 2);
endtask

`SVR_TEST(sync_sec_e1)

// HELD SECONDARY SLOT
// The scene of sync_sec_e1 with the pilot secondary code in slot 5, which no channel runs,
// so only the hold of svr_lock can refuse a write to it. Slot 6 is never held.
localparam int HeldSlot = 5;
localparam int FreeSlot = 6;

function automatic logic [19:0] secondary_reg(int slot, int component, int word);
  return 20'h0_6000 + 20'(slot * 'h20 + component * 'h10 + 4 * word);
endfunction

function automatic logic [19:0] slot_reg(int slot, int offset);
  return SlotBase + 20'(slot * 'h40 + offset);
endfunction

// Every secondary word and length of the held slot is refused and reads back unchanged,
// the other words of that slot and the secondary code of a free slot are written.
task automatic held_slot_writes(logic [31:0] pilot[4], string when);
  int refused = failures;
  wr(secondary_reg(HeldSlot, 0, 0), ~pilot[0], SlvErr);
  wr(secondary_reg(HeldSlot, 0, 3), 32'hFFFF_FFFF, SlvErr);
  wr(secondary_reg(HeldSlot, 0, 0), 32'h0000_FF00, SlvErr, 4'b0010);
  wr(secondary_reg(HeldSlot, 1, 0), 32'h1234_5678, SlvErr);
  wr(secondary_reg(HeldSlot, 1, 2), 32'h0000_0001, SlvErr);
  wr(slot_reg(HeldSlot, 'h04), 24, SlvErr);
  wr(slot_reg(HeldSlot, 'h08), 25, SlvErr);
  for (int w = 0; w < 4; w++) begin
    rd_expect(secondary_reg(HeldSlot, 0, w), pilot[w]);
    rd_expect(secondary_reg(HeldSlot, 1, w), 0);
  end
  rd_expect(slot_reg(HeldSlot, 'h04), 25, 'hFF);
  rd_expect(slot_reg(HeldSlot, 'h08), 0, 'hFF);

  // Words outside the secondary code
  wr(slot_reg(HeldSlot, 'h10), 32'h0000_0300);
  wr(slot_reg(HeldSlot, 'h24), 32'h0000_0340);
  rd_expect(slot_reg(HeldSlot, 'h10), 32'h0000_0300, 32'h0001_3FFF);
  rd_expect(slot_reg(HeldSlot, 'h24), 32'h0000_0340, 32'h0001_3FFF);

  // Free slot
  wr(secondary_reg(FreeSlot, 0, 0), ~pilot[0]);
  wr(secondary_reg(FreeSlot, 1, 1), 32'hA5A5_A5A5);
  wr(slot_reg(FreeSlot, 'h04), 25);
  wr(slot_reg(FreeSlot, 'h08), 40);
  rd_expect(secondary_reg(FreeSlot, 0, 0), ~pilot[0]);
  rd_expect(secondary_reg(FreeSlot, 1, 1), 32'hA5A5_A5A5);
  rd_expect(slot_reg(FreeSlot, 'h04), 25, 'hFF);
  rd_expect(slot_reg(FreeSlot, 'h08), 40, 'hFF);
  $display("held slot writes %s: %0d checks failed", when, failures - refused);
endtask

task automatic test_sec_held_write();
  longint start;
  bit none[];
  bit chips[];
  logic [31:0] pilot[4] = '{default: '0};
  clock_limit = 24_000_000;
  sec_e1_scene(HeldSlot, start);
  chips = sync_sat.pilot_secondary;
  foreach (chips[k]) pilot[k/32][k%32] = chips[k];
  load_secondary(HeldSlot, 1, none);
  sec_e1_start(start);

  // Held from the reseed of the start, before any sync
  sync_run_for(3 * 98208, 98208);
  held_slot_writes(pilot, "before the sync");

  sync_wait_declared(150 * 98208, 4 * 98208);
  if (sync_declared < 0) begin
    fail("no secondary sync within 150 ms");
  end else begin
    held_slot_writes(pilot, "after the sync");
    sync_run_for(44 * 98208, 4 * 98208);
    sync_status(1'b1, 1'b1);
  end

  // The stop reseeds the channel and releases the slot once its last dump has passed
  wr(chan_reg(0, 'h28), 4);
  sync_run_for(2 * 98208, 98208);
  wr(secondary_reg(HeldSlot, 0, 0), pilot[0]);
  wr(slot_reg(HeldSlot, 'h04), 25);
  final_ring(0);
  sync_scan();
  check_prompt_power(0);
  sec_e1_verdict(start, 1);
endtask

`SVR_TEST(sec_held_write)

// L5 PILOT SECONDARY SYNC
// The 20-chip pilot secondary code of L5 at 1 ms epochs, from code memory, syncs on the
// 21st live dump at the earliest. Blocks of 4 ms run with four-quadrant discriminators.
task automatic test_sync_sec_l5();
  longint start;
  bit chips[];
  bit data_chips[];
  clock_limit = 10_000_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  sync_next_record = ring_checked[0];
  sync_band = Bands - 1;
  sync_sat = add_satellite(sync_band, SVR_RF_L5, 64'(seed) * 1000 + 9, -1475.0, 47.0, 5120.5);
  chips = sync_sat.pilot_code;
  data_chips = sync_sat.data_code;
  load_memory_code(6, 200, chips, 1'b0, data_chips);
  chips = sync_sat.pilot_secondary;
  load_secondary(6, 0, chips);
  write_loop_set(1, 1.0e-3, 30.0, 15.0, 10.0, BpskErrorLsb, 268435456.0 / 115.0, sync_set_word(2));
  write_loop_set(2, 4.0e-3, 15.0, 2.0, 4.0, BpskErrorLsb, 268435456.0 / 115.0,
                 sync_set_word(2) | LoopFourQuadrant);
  write_lock_set(1, 2, 4, 7680, 6, 3, 64, 6, 18);
  sync_modulus = 20;
  sync_block = 4;
  sync_secondary = 1'b1;
  sync_four = 1'b1;
  start = period_now() + 3000;
  place_secondary(sync_sat, sync_band, start, 20, 16);
  release_input();
  truth_limit = 0.2;
  sync_start(0, sync_sat, 6, start, 1, 2048, 3072, 'h0114, loop_word(1'b1, 1, 1), sync_band);
  sync_wait_declared(50 * 98208);
  if (sync_declared < 0) begin
    fail("no secondary sync within 50 ms");
  end else begin
    sync_run_for(25 * 98208);
    sync_status(1'b1, 1'b1);
  end
  final_ring(0);
  sync_scan();
  check_prompt_power(0);
  $display("secondary sync after %.1f ms, %0d dumps, %0d synced, %0d full blocks, %0d wiped prompts negative",
           (sync_declared - start) / 32736.0, sync_dumps, sync_synced_dumps, sync_full_blocks, sync_wiped_negative);
  if (sync_full_blocks < 4) fail($sformatf("only %0d blocks of 4 epochs", sync_full_blocks));
  if (sync_wiped_negative != 0) fail($sformatf("%0d wiped pilot prompts are negative", sync_wiped_negative));
endtask

`SVR_TEST(sync_sec_l5)

// FULL-LENGTH L5 AND E5A
// Every channel of the build runs a two-component 10,230-chip BPSK(10) code on the last
// band, L5 from code memory and E5a from Gold pairs with the short cycle of register A.
// Half of them get a slew of 2,000 chips every half millisecond, which keeps the code step
// at its limit of 2^28 from their second dump on, and the other half stay on the truth.
// An empty window word fires an assertion in the code unit and would also change the dump
// against the model.
task automatic test_l5_full_windows();
  svr_rf_sat sat[2];
  logic [13:0] taps[2] = '{14'h1B00, 14'h18ED};
  logic [13:0] pilot_init[2] = '{14'h1FFF, 14'h0CB5};
  logic [13:0] data_init[2] = '{14'h1FFF, 14'h1742};
  int cycle[2] = '{8190, 0};
  logic [31:0] gold[8];
  bit chips[];
  bit data_chips[];
  longint start;
  longint last_dump[];
  int dumps[];
  int slow_gaps = 0;
  int band = Bands - 1;
  logic [31:0] value;
  int gen;
  clock_limit = 2_000_000;
  bring_up();
  ring_setup(0, 32'h1000_0000, 18);
  sync_next_record = ring_checked[0];

  // Codes
  sat[0] = add_satellite(band, SVR_RF_L5, 64'(seed) * 1000 + 21, 1520.0, 50.0, 2500.25);
  sat[1] = add_satellite(band, SVR_RF_E5A, 64'(seed) * 1000 + 22, -870.0, 50.0, 8100.5);
  chips = sat[0].pilot_code;
  data_chips = sat[0].data_code;
  load_memory_code(0, 0, chips, 1'b0, data_chips);
  gold_chips(10230, taps, pilot_init, cycle, chips);
  gold_chips(10230, taps, data_init, cycle, data_chips);
  sat[1].set_code(SVR_RF_PILOT, chips);
  sat[1].set_code(SVR_RF_DATA, data_chips);
  gold = '{32'(taps[0]), 32'(pilot_init[0]) | (32'(cycle[0]) << 16), 32'(taps[1]), 32'(pilot_init[1]),
           32'(taps[0]), 32'(data_init[0]) | (32'(cycle[0]) << 16), 32'(taps[1]), 32'(data_init[1])};
  write_slot(1, 10230, 1'b0, 0, 0, 32'h0001_0000, 32'h0001_0000, gold);
  release_input();
  wait_clocks(600);

  // Channels: even pairs on the truth, odd pairs slewing
  start = period_now() + 400 + 60 * Channels;
  for (int c = 0; c < Channels; c++) begin
    bit slewing = (c / 2) % 2 == 1;
    sync_start(c, sat[c % 2], c % 2, start, 1, 2048, 3072, 'h0101, 0, band);
    if (slewing) truth_sat[c] = null;
  end
  for (int c = 0; c < Channels; c++)
    if ((c / 2) % 2 == 1) begin
      current_gen(c, gen);
      set_cmd_gen(c, gen);
      wr(chan_reg(c, 'h30), 32'sd2000 <<< 20);
    end

  // Run and dump spacing
  last_dump = new[Channels];
  dumps = new[Channels];
  foreach (last_dump[c]) last_dump[c] = -1;
  for (int done = 0; done < 12 * 49104; done += 49104) begin
    for (int c = 2; c < Channels; c += 4) begin
      wr(chan_reg(c, 'h30), 32'sd2000 <<< 20);
      if (c + 1 < Channels) wr(chan_reg(c + 1, 'h30), 32'sd2000 <<< 20);
    end
    wait_clocks(49104);
    check_ring(0);
    for (logic [31:0] index = sync_next_record; index != ring_checked[0]; index++) begin
      int words[32];
      int c;
      longint sample;
      read_record(0, index, words);
      if ((words[0] & 'hF) != 1) continue;
      c = (words[0] >> 4) & 'hFF;
      sample = longint'(unsigned'(words[2])) | (longint'(words[3] & 'hFFFF) << 32);
      if ((c / 2) % 2 == 1 && dumps[c] >= 2 && sample - last_dump[c] > 27400) slow_gaps++;
      if ((words[0] & 32'h0060_0000) != 0)
        fail($sformatf("channel %0d dump at sample %0d: saturation or overrun flag", c, sample));
      last_dump[c] = sample;
      dumps[c]++;
    end
    sync_next_record = ring_checked[0];
  end
  final_ring(0);

  // Flags and counts
  rd(20'h0_1028, value);
  if (value != 0) fail($sformatf("OVERRUNS %0d", value));
  for (int c = 0; c < Channels; c++) begin
    rd(chan_reg(c, 'h44), value);
    if (value[1:0] != 0) fail($sformatf("channel %0d FLAGS %0b", c, value[1:0]));
    if (dumps[c] < ((c / 2) % 2 == 1 ? 5 : 4)) fail($sformatf("channel %0d wrote %0d dump records", c, dumps[c]));
  end
  if (slow_gaps != 0) fail($sformatf("%0d epochs of a slewing channel longer than at the step limit", slow_gaps));
  for (int c = 0; c < Channels; c++) if ((c / 2) % 2 == 0) check_prompt_power(c);
  begin
    int fewest = dumps[0];
    int most = dumps[0];
    foreach (dumps[c]) begin
      if (dumps[c] < fewest) fewest = dumps[c];
      if (dumps[c] > most) most = dumps[c];
    end
    $display("%0d channels, %0d to %0d dumps each", Channels, fewest, most);
  end
endtask

`SVR_TEST(l5_full_windows)
