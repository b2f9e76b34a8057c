// ERROR RESPONSES AND REFUSED RING SETTINGS
import "DPI-C" function int svr_search_lost();

localparam logic [1:0] DecErr = 2'b11;
localparam logic [31:0] MeasRingBase = 32'h2000_0000;

task automatic poll_register(logic [19:0] addr, logic [31:0] mask, logic [31:0] want, int limit, string what);
  logic [31:0] data;
  int waited = 0;
  rd(addr, data);
  while ((data & mask) != want && waited < limit) begin
    wait_clocks(32);
    waited += 32;
    rd(addr, data);
  end
  if ((data & mask) != want)
    fail($sformatf("%s: %05h reads %08h after %0d clocks", what, addr, data, waited));
endtask

task automatic expect_register_bit(logic [19:0] addr, int bit_index, bit want, string what);
  logic [31:0] data;
  rd(addr, data);
  if (data[bit_index] !== want) fail($sformatf("%s: bit %0d of %05h is %0b", what, bit_index, addr, data[bit_index]));
endtask

// Every measurement record of the run is either in the ring or in its LOST, once the TIC
// is off and its last records have left
task automatic check_measurement_count(logic [31:0] first_index);
  logic [31:0] tics, published, lost;
  wr(TicCtrl, 0);
  wait_clocks(3000);
  rd(TicSeq, tics);
  rd(ring_reg(1, 'h10), published);
  rd(ring_reg(1, 'h20), lost);
  $display("measurement ring: %0d TICs of %0d channels, %0d records published, LOST %0d", tics, Channels,
           published - first_index, lost);
  if ((published - first_index) + lost != tics * Channels)
    fail($sformatf("%0d TICs of %0d channels, but %0d records published and %0d lost", tics, Channels,
                   published - first_index, lost));
endtask

task automatic start_tics(int period);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  wr(TicPeriod, period);
  wr(TicCtrl, 1);
endtask

// ACCUMULATOR SATURATION
// Port samples held at +7 with DC removal off reach the correlators as level 7 on both
// rails, and carrier phase 0 wipes them to 56. Channels 0 and 1 run a 128-chip code of one
// sign at 786,432 / 2^32 chip per sample, so an integration holds 699,051 samples and
// passes the 599,187 after which 56 per sample fills a 26-bit accumulator. Channel 2 runs
// the same code at the BPSK(1) rate and dumps every 4,096 samples without clipping.
localparam logic [31:0] SlowRate = 32'h000C_0000;
localparam logic [31:0] AccPositive = 32'h01FF_FFFF;
localparam logic [31:0] AccNegative = 32'hFE00_0000;

logic [31:0] saturation_scanned;
int saturated_dumps[Channels];
int clean_dumps[Channels];

// Reads the dump records published since the last scan before the model checks them
task automatic scan_saturation();
  logic [31:0] published;
  int words[32];
  rd(ring_reg(0, 'h10), published);
  for (logic [31:0] index = saturation_scanned; index != published; index++) begin
    int channel;
    logic [31:0] want;
    read_record(0, index, words);
    channel = (words[0] >> 4) & 'hFF;
    if (channel >= Channels || (words[0] & 'hF) != 1) begin
      fail($sformatf("ring 0 index %0d holds type %0d channel %0d", index, words[0] & 'hF, channel));
      continue;
    end
    if (channel == 2) begin
      if (words[0][21]) fail($sformatf("channel 2 dump at index %0d flags saturation", index));
      clean_dumps[channel]++;
      continue;
    end
    if (!words[0][21]) begin
      fail($sformatf("channel %0d dump at index %0d of a 699,051-sample integration is not flagged", channel, index));
      continue;
    end
    want = channel == 0 ? AccPositive : AccNegative;
    for (int word = 5; word <= 16; word++)
      if (words[word] != want)
        fail($sformatf("channel %0d dump at index %0d word %0d reads %08h, saturated value %08h", channel, index,
                       word, words[word], want));
    saturated_dumps[channel]++;
  end
  saturation_scanned = published;
  check_ring(0);
endtask

task automatic test_saturation();
  chan_cfg_t cfg;
  bit plus[] = new[128];
  bit minus[] = new[128];
  logic [31:0] data;
  longint start;
  int waited = 0;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  saturation_scanned = ring_checked[0];
  wr(IrqEnable, 32'h400);
  foreach (plus[k]) begin
    plus[k] = 1'b0;
    minus[k] = 1'b1;
  end
  load_memory_code(61, 3000, plus, 1'b1);
  load_memory_code(62, 3100, minus, 1'b1);

  // Constant input
  wr(20'h0_2000, 0);
  @(negedge clk);
  quiet_i = 4'd7;
  quiet_q = 4'd7;

  // Two slow channels near the end of the code, so the dry-run epoch comes early
  cfg = '{slot: 61, modulation: 0, band: 0, carr_inc: 32'h0, code_inc: SlowRate, early_late: 2048, very: 3072,
          epoch_modulus: 'h0101, loop: 0};
  start = period_now() + 400;
  stage_channel(0, cfg);
  start_channel(0, start, 127, 0);
  cfg.slot = 62;
  stage_channel(1, cfg);
  start_channel(1, start, 127, 0);
  cfg.slot = 61;
  cfg.code_inc = 32'h0800_0000;
  stage_channel(2, cfg);
  start_channel(2, start, 0, 0);

  // Clean dumps raise nothing
  wait_clocks(60000);
  scan_saturation();
  for (int c = 0; c < Channels; c++) rd_expect(chan_reg(c, 'h44), 0, 32'h3);
  rd_expect(ErrorReg, 0, 32'h12);
  expect_irq_bit(10, 1'b0, "dumps without clipping");

  // First full integration of channels 0 and 1
  while ((saturated_dumps[0] == 0 || saturated_dumps[1] == 0) && waited < 2_400_000) begin
    wait_clocks(200_000);
    waited += 200_000;
    scan_saturation();
  end
  if (saturated_dumps[0] == 0 || saturated_dumps[1] == 0)
    fail($sformatf("%0d and %0d saturated dumps of channels 0 and 1 after %0d clocks", saturated_dumps[0],
                   saturated_dumps[1], waited));
  if (clean_dumps[2] < 100) fail($sformatf("only %0d dumps of channel 2", clean_dumps[2]));

  // Flags, error and interrupt
  rd_expect(chan_reg(0, 'h44), 32'h2, 32'h7);
  rd_expect(chan_reg(1, 'h44), 32'h2, 32'h7);
  rd_expect(chan_reg(2, 'h44), 32'h0, 32'h7);
  rd_expect(ErrorReg, 32'h10, 32'h1F);
  rd_expect(20'h0_1028, 0);
  expect_irq_bit(10, 1'b1, "saturated dumps");
  wait_clocks(2);
  if (irq !== 1'b1) fail("irq_o low with the channel error source enabled and set");

  // W1C clearing, with the next saturated dump hundreds of thousands of samples away
  wr(chan_reg(0, 'h44), 32'h2);
  rd_expect(chan_reg(0, 'h44), 32'h0, 32'h7);
  rd_expect(chan_reg(1, 'h44), 32'h2, 32'h7);
  wr(ErrorReg, 32'h10);
  rd_expect(ErrorReg, 0, 32'h1F);
  wr(IrqStatus, 32'h400);
  expect_irq_bit(10, 1'b0, "a W1C write");
  wait_clocks(2);
  if (irq !== 1'b0) fail("irq_o high after the channel error status was cleared");

  // Stop the slow channels and drain
  wr(chan_reg(0, 'h28), 4);
  wr(chan_reg(1, 'h28), 4);
  wait_clocks(20000);
  scan_saturation();
  rd(20'h0_1028, data);
  if (data != 0) fail($sformatf("OVERRUNS %0d", data));
  final_ring(0);
  $display("saturated dumps: %0d of channel 0, %0d of channel 1; %0d clean dumps of channel 2", saturated_dumps[0],
           saturated_dumps[1], clean_dumps[2]);
endtask

// DECERR ON THE MEASUREMENT RING
// One slot of the measurement ring answers DECERR while the dump ring runs beside it.
task automatic test_ring_decerr();
  logic [31:0] data, first_index, failed_slot, index_at_error, lost_at_error;
  int waited = 0;
  bring_up();
  u_mem.stall_pct = 20;
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, MeasRingBase, 12);
  first_index = ring_checked[1];
  wr(IrqEnable, 32'h40);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  start_tics(1024);
  for (int k = 0; k < 3; k++) begin
    wait_clocks(6000);
    check_ring(0);
    check_ring(1);
  end

  // A slot about four TICs ahead of the writer fails from now on
  rd(ring_reg(1, 'h10), data);
  failed_slot = (data + 12) % 64;
  u_mem.fail_range(MeasRingBase + failed_slot * 64, MeasRingBase + failed_slot * 64 + 64, DecErr);
  do begin
    wait_clocks(2000);
    waited += 2000;
    check_ring(0);
    rd(ring_reg(1, 'h24), data);
  end while (!data[0] && waited < 60000);
  if (!data[0]) begin
    fail("measurement ring STATUS[0] clear 60,000 clocks after its slot began to answer DECERR");
    return;
  end

  // Error stop of ring 1 alone
  rd(ring_reg(1, 'h0C), data);
  if (data[0]) fail("measurement ring CTRL[0] still set after DECERR");
  rd(ring_reg(1, 'h10), index_at_error);
  if (index_at_error % 64 != failed_slot)
    fail($sformatf("WR_INDEX stopped at %0d, not at the failed slot %0d", index_at_error, failed_slot));
  rd(ring_reg(1, 'h20), lost_at_error);
  if (lost_at_error == 0) fail("measurement ring LOST is 0 after DECERR");
  expect_register_bit(ErrorReg, 0, 1'b1, "DECERR");
  expect_irq_bit(6, 1'b1, "DECERR");
  expect_register_bit(IrqRaw, 6, 1'b1, "a ring in error stop");
  if (irq !== 1'b1) fail("irq_o low with the ring error source enabled and set");
  rd_expect(ring_reg(0, 'h0C), 1, 1);
  rd_expect(ring_reg(0, 'h24), 0, 1);
  check_ring(1);

  // TICs go on and their records are counted while the ring is stopped
  wait_clocks(12000);
  check_ring(0);
  rd_expect(ring_reg(1, 'h10), index_at_error);
  rd(ring_reg(1, 'h20), data);
  if (data < lost_at_error + 3 * Channels)
    fail($sformatf("measurement ring LOST went from %0d to %0d over four TICs while stopped", lost_at_error, data));
  check_ring(1);

  // Resume writes the next record into the failed slot
  u_mem.clear_failures();
  wr(ErrorReg, 1);
  wr(IrqStatus, 32'h40);
  wr(ring_reg(1, 'h0C), 1);
  rd_expect(ring_reg(1, 'h24), 0, 1);
  expect_register_bit(IrqRaw, 6, 1'b0, "the ring was enabled again");
  for (int k = 0; k < 4; k++) begin
    wait_clocks(6000);
    check_ring(0);
    check_ring(1);
  end
  rd(ring_reg(1, 'h10), data);
  if (data - index_at_error < 2 * Channels)
    fail($sformatf("only %0d measurement records after the ring was enabled again", data - index_at_error));
  expect_register_bit(ErrorReg, 0, 1'b0, "the resumed ring");
  check_measurement_count(first_index);
  final_ring(0);
  final_ring(1);
endtask

// MEASUREMENT RING FULL
// A 64-entry measurement ring left unread keeps its oldest records and drops the rest.
task automatic test_meas_ring_full();
  logic [31:0] data, first_index, lost_before;
  int words[32];
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, MeasRingBase, 12);
  first_index = ring_checked[1];
  wr(IrqEnable, 32'h80);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  start_tics(1024);

  // Thirty TICs, read by the checks but not consumed
  for (int k = 0; k < 9; k++) begin
    wait_clocks(10000);
    check_ring(0);
    check_ring(1, 1'b0);
  end
  rd(ring_reg(1, 'h10), data);
  if (data - first_index != 64) fail($sformatf("WR_INDEX advanced by %0d on a ring of 64", data - first_index));
  expect_register_bit(ring_reg(1, 'h24), 2, 1'b1, "a measurement ring left unread");
  rd(ring_reg(1, 'h20), lost_before);
  if (lost_before == 0) fail("measurement ring LOST is 0 on a full ring");
  expect_irq_bit(7, 1'b1, "measurement records dropped");
  if (irq !== 1'b1) fail("irq_o low with the record-lost source enabled and set");
  rd_expect(ring_reg(0, 'h20), 0);

  // The ring holds the first records, in TIC and channel order
  for (int index = 0; index < 64; index++) begin
    read_record(1, first_index + 32'(index), words);
    if (((words[0] >> 4) & 'hFF) != index % Channels || words[10] != index / Channels + 1)
      fail($sformatf("measurement ring index %0d holds channel %0d of TIC %0d, expected channel %0d of TIC %0d",
                     index, (words[0] >> 4) & 'hFF, words[10], index % Channels, index / Channels + 1));
  end

  // Room again, and the first new record carries the count
  wr(ring_reg(1, 'h14), ring_checked[1]);
  expect_register_bit(ring_reg(1, 'h24), 2, 1'b0, "RD_INDEX reached WR_INDEX");
  rd(ring_reg(1, 'h20), lost_before);
  wait_clocks(4000);
  rd(ring_reg(1, 'h10), data);
  if (data == ring_checked[1]) fail("no measurement record published after the ring was read");
  else begin
    read_record(1, ring_checked[1], words);
    if ((words[1] & 'hFFFF) < (lost_before & 'hFFFF))
      fail($sformatf("first measurement record after the drops carries lost %0d, LOST was %0d", words[1] & 'hFFFF,
                     lost_before));
    if (words[10] <= 64 / Channels + 1)
      fail($sformatf("first measurement record after the drops is of TIC %0d", words[10]));
  end

  // A consumer that keeps up loses nothing more
  wr(IrqStatus, 32'h80);
  for (int k = 0; k < 3; k++) begin
    wait_clocks(5000);
    check_ring(0);
    check_ring(1);
  end
  rd(ring_reg(1, 'h20), data);
  if (data != lost_before) fail($sformatf("measurement ring LOST went from %0d to %0d with the ring read", lost_before,
                                          data));
  expect_irq_bit(7, 1'b0, "reading kept up");
  check_measurement_count(first_index);
  final_ring(0);
  final_ring(1);
endtask

// SEARCH RECORDS LOST
// A one-row search with no handoff is submitted to a disabled search ring, then to a ring
// whose RD_INDEX leaves no free entry, and then to a ring with room.
task automatic wait_search_records(int count);
  poll_register(AcqRecords, 32'hFFFF, 32'(count), 3_000_000, $sformatf("search %0d", count));
  wait_clocks(300);
endtask

task automatic test_search_ring_full();
  search_cfg_t cfg;
  int words[16];
  bit started;
  logic [31:0] published, status;
  bring_up();
  search_setup();
  load_random_code(0, 0, 1023);
  release_input();
  wr(IrqEnable, 32'h180);
  cfg = l1_search(0, 0);
  cfg.handoff = 1'b0;
  cfg.first = 1;
  cfg.last = 1;
  stage_search(cfg);
  rd(ring_reg(2, 'h10), published);

  // Disabled ring
  wr(ring_reg(2, 'h0C), 0);
  wr(Submit, 1);
  wait_search_records(1);
  rd_expect(ring_reg(2, 'h20), 1);
  rd_expect(ring_reg(2, 'h10), published);
  expect_irq_bit(8, 1'b1, "a search record produced");
  expect_irq_bit(7, 1'b1, "a search record dropped on a disabled ring");
  if (svr_search_lost() != 0) fail("the model had no search to lose");
  check_ring(2, 1'b0);

  // Full ring: 64 published and unread
  wr(ring_reg(2, 'h14), published - 64);
  wr(ring_reg(2, 'h0C), 1);
  rd(ring_reg(2, 'h24), status);
  if (status[2:0] != 3'b110) fail($sformatf("search ring STATUS %0h with 64 unread records, expected full and idle",
                                            status[2:0]));
  wr(IrqStatus, 32'h180);
  wr(Submit, 1);
  wait_search_records(2);
  rd_expect(ring_reg(2, 'h20), 2);
  rd_expect(ring_reg(2, 'h10), published);
  expect_irq_bit(7, 1'b1, "a search record dropped on a full ring");
  if (svr_search_lost() != 0) fail("the model had no search to lose");
  check_ring(2, 1'b0);

  // Room again: the record keeps its sequence and carries the count
  wr(ring_reg(2, 'h14), published);
  expect_register_bit(ring_reg(2, 'h24), 2, 1'b0, "RD_INDEX back at WR_INDEX");
  wr(Submit, 1);
  next_search_record(words, started);
  if ((words[1] & 'hFFFF) != 2) fail($sformatf("search record after two drops carries lost %0d", words[1] & 'hFFFF));
  if (words[0][11:4] != 2) fail($sformatf("published search record has tag %0d, expected 2", words[0][11:4]));
  if (started) fail("a search without handoff started a channel");
  rd_expect(AcqRecords, 3, 32'hFFFF);
  rd_expect(ring_reg(2, 'h20), 2);
  rd_expect(ring_reg(2, 'h10), published + 1);
endtask

// REFUSED RING SETTINGS
task automatic test_ring_settings();
  logic [31:0] data;
  int bad_sizes[4] = '{0, 11, 25, 31};
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  release_input();

  // SIZE range on disabled, idle rings
  for (int ring = 1; ring < 3; ring++) begin
    foreach (bad_sizes[k]) wr(ring_reg(ring, 'h04), bad_sizes[k], SlvErr);
    rd_expect(ring_reg(ring, 'h04), 12, 32'h1F);
    wr(ring_reg(ring, 'h04), 24);
    rd_expect(ring_reg(ring, 'h04), 24, 32'h1F);
    wr(ring_reg(ring, 'h04), 25, SlvErr);
    rd_expect(ring_reg(ring, 'h04), 24, 32'h1F);
    wr(ring_reg(ring, 'h04), 12);
    wr(ring_reg(ring, 'h00), 32'h3000_0000);
    rd_expect(ring_reg(ring, 'h00), 32'h3000_0000);
    wr(ring_reg(ring, 'h00), 0);
  end

  // Enabled ring
  start_fast_channels(Channels);
  wait_clocks(4000);
  wr(ring_reg(0, 'h00), 32'h5000_0000, SlvErr);
  wr(ring_reg(0, 'h00), 32'h0000_0050, SlvErr, 4'b0001);
  wr(ring_reg(0, 'h04), 14, SlvErr);
  wr(ring_reg(0, 'h04), 16, SlvErr);
  wr(ring_reg(0, 'h04), 11, SlvErr);
  rd_expect(ring_reg(0, 'h00), 32'h1000_0000);
  rd_expect(ring_reg(0, 'h04), 16, 32'h1F);
  rd_expect(ring_reg(0, 'h0C), 1, 1);

  // Host page addresses off the word grid
  rd(ring_reg(0, 'h00) + 2, data, SlvErr);
  wr(ring_reg(0, 'h00) + 2, 32'h5000_0000, SlvErr);
  wr(ring_reg(0, 'h0C) + 1, 0, SlvErr);
  rd(20'h0_0001, data, SlvErr);
  wr(IrqEnable + 3, 32'hFFFF_FFFF, SlvErr);
  rd_expect(ring_reg(0, 'h00), 32'h1000_0000);
  rd_expect(ring_reg(0, 'h0C), 1, 1);
  rd_expect(IrqEnable, 0, 32'hFFF);
  run_and_check(8000, 4000);

  // Disabled with records waiting on a stalled memory
  u_mem.stall_pct = 100;
  wait_clocks(4000);
  wr(ring_reg(0, 'h0C), 0);
  rd(ring_reg(0, 'h24), data);
  if (data[1]) fail("dump ring STATUS[1] idle with records waiting on a stalled memory");
  wr(ring_reg(0, 'h00), 32'h5000_0000, SlvErr);
  wr(ring_reg(0, 'h04), 14, SlvErr);
  rd_expect(ring_reg(0, 'h00), 32'h1000_0000);
  rd_expect(ring_reg(0, 'h04), 16, 32'h1F);
  u_mem.stall_pct = 0;
  poll_register(ring_reg(0, 'h24), 32'h2, 32'h2, 20000, "dump ring idle after the memory resumed");
  check_ring(0);

  // Accepted once idle, and the records follow the new setting
  ring_setup(0, 32'h5000_0000, 14);
  rd_expect(ring_reg(0, 'h00), 32'h5000_0000);
  rd_expect(ring_reg(0, 'h04), 14, 32'h1F);
  run_and_check(20000, 5000);
  final_ring(0);
endtask

// RECORD BUFFER FULL
// With the memory stalled the writer's 128 record slots fill while the dump ring still has
// room. Bursts whose beats had all left before the stall may hold no slot, so up to eight
// more records than the buffer holds can come out after it.
task automatic test_record_buffer_full();
  logic [31:0] at_stall, lost_at_stop, published, data;
  bring_up();
  sb_on[0] = 1'b1;
  ring_setup(0, 32'h1000_0000, 18);
  wr(IrqEnable, 32'h80);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  run_and_check(8000, 4000);
  rd_expect(ring_reg(0, 'h20), 0);

  // About 540 dumps against a stalled memory
  u_mem.stall_pct = 100;
  wait_clocks(200);
  rd(ring_reg(0, 'h10), at_stall);
  wait_clocks(3 * 410 * 180);
  rd_expect(ring_reg(0, 'h10), at_stall);
  expect_register_bit(ring_reg(0, 'h24), 2, 1'b0, "a ring of 2,048 entries with a stalled memory");
  for (int c = 0; c < Channels; c++) wr(chan_reg(c, 'h28), 4);
  wait_clocks(3000);
  rd(ring_reg(0, 'h20), lost_at_stop);
  if (lost_at_stop == 0) fail("dump ring LOST is 0 after 540 dumps against a stalled memory");
  expect_irq_bit(7, 1'b1, "records dropped on a full buffer");
  rd_expect(20'h0_4100, 0);

  // The buffer drains into the ring
  u_mem.stall_pct = 0;
  poll_register(ring_reg(0, 'h24), 32'h2, 32'h2, 40000, "dump ring idle after the memory resumed");
  rd(ring_reg(0, 'h10), published);
  $display("record buffer: %0d records published after the stall, LOST %0d", published - at_stall, lost_at_stop);
  if (published - at_stall < 128 || published - at_stall > 136)
    fail($sformatf("%0d records published from a stalled buffer of 128 slots", published - at_stall));
  rd_expect(ring_reg(0, 'h20), lost_at_stop);
  final_ring(0);
  if (sb.final_check() != 0) fail("ring scoreboard after the drain");
endtask

// LATE HANDOFF
// A margin of 16 samples is under StartLead, so every start of the handoff is late. The
// search retries three times, gives up and still records the handoff words, and the
// target channel keeps running its own code.
task automatic test_search_late_handoff();
  svr_rf_sat sat;
  search_cfg_t cfg;
  int words[16];
  bit started;
  logic [31:0] status_before, status_after;
  bring_up();
  search_setup();
  sat = add_satellite(0, SVR_RF_L1CA, 520, 2345.0, 50.0, 512.3);
  load_satellite_code(sat, 0, 0);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(1);
  wait_clocks(3000);
  rd(chan_reg(0, 'h2C), status_before);
  cfg = l1_search(0, 0);
  cfg.first = 0;
  cfg.last = 4;
  cfg.margin = 16;
  stage_search(cfg);
  wr(Submit, 1);
  next_search_record(words, started);
  if (!words[0][22]) fail("no handoff attempted on a 50 dB-Hz peak");
  if (words[0][23] || started) fail("a handoff with a 16-sample margin was accepted");
  if (!words[0][24]) fail("record of a late handoff does not flag the late answer");
  if (words[2][31:30] != 3) fail($sformatf("late handoff gave up after %0d retries, expected 3", words[2][31:30]));
  if (words[0][19:12] != 0) fail($sformatf("refused handoff records generation %0d", words[0][19:12]));
  check_handoff_truth(words, sat, 0, 1);
  rd(chan_reg(0, 'h2C), status_after);
  if (status_after[15:8] != status_before[15:8] || !status_after[0])
    fail($sformatf("channel STATUS %08h after the refused handoff, %08h before", status_after, status_before));
  run_and_check(40000, 20000);
  final_ring(0);
endtask

// EXOKAY
// bresp bit 1 alone marks an error, so EXOKAY publishes like OKAY. The memory model keeps
// no data for a burst answered EXOKAY, so those records are counted but not compared, and
// the model's end check, which would take them for missing records, is not run.
task automatic test_ring_exokay();
  logic [31:0] data, index_before, index_after, status;
  int exokay = 0;
  int unsigned first_burst;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  wr(IrqEnable, 32'h40);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  run_and_check(8000, 4000);

  // Every slot of the dump ring answers EXOKAY for a while
  rd(ring_reg(0, 'h10), index_before);
  first_burst = u_mem.store.log.size();
  u_mem.fail_range(32'h1000_0000, 32'h1001_0000, 2'b01);
  wait_clocks(12000);
  u_mem.clear_failures();
  wait_clocks(2000);
  rd(ring_reg(0, 'h10), index_after);
  for (int k = int'(first_burst); k < u_mem.store.log.size(); k++)
    if (u_mem.store.log[k].resp == 2'b01) exokay++;
  $display("EXOKAY: %0d responses, WR_INDEX from %0d to %0d", exokay, index_before, index_after);
  if (exokay < 10) fail($sformatf("only %0d EXOKAY responses", exokay));
  if (index_after - index_before < exokay)
    fail($sformatf("WR_INDEX advanced by %0d over %0d EXOKAY responses", index_after - index_before, exokay));
  rd(ring_reg(0, 'h24), status);
  if (status[0]) fail("STATUS[0] error stop after EXOKAY responses");
  rd_expect(ring_reg(0, 'h0C), 1, 1);
  rd_expect(ring_reg(0, 'h20), 0);
  rd(ErrorReg, data);
  if (data[0]) fail("ERROR[0] set by EXOKAY responses");
  expect_irq_bit(6, 1'b0, "EXOKAY responses");

  // Skip the records written under EXOKAY and check those after them
  ring_checked[0] = index_after;
  wr(ring_reg(0, 'h14), index_after);
  run_and_check(12000, 4000);
  rd(ring_reg(0, 'h10), data);
  if (data == index_after) fail("no record published after the EXOKAY window");
endtask

`SVR_TEST(saturation)
`SVR_TEST(ring_decerr)
`SVR_TEST(meas_ring_full)
`SVR_TEST(search_ring_full)
`SVR_TEST(ring_settings)
`SVR_TEST(record_buffer_full)
`SVR_TEST(search_late_handoff)
`SVR_TEST(ring_exokay)
