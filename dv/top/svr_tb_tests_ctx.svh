// CONTEXT UNIT STEPS
import "DPI-C" function int svr_model_slew_drops();
import "DPI-C" function int svr_model_slew_drops_either();
import "DPI-C" function void svr_model_exact_control(int on);
import "DPI-C" function void svr_model_control_taken(longint cycle, int channel, int data);

localparam logic [19:0] SampleHi = 20'h0_1004;
localparam logic [19:0] TicSeq = 20'h0_1010;
localparam logic [19:0] SlewDrops = 20'h0_101C;
localparam logic [19:0] Overruns = 20'h0_1028;
localparam logic [31:0] QuarterRate = 32'h4000_0000;  // 0.25 chip per sample, 512 samples per 128 chips

// Reseed handshakes after svr_ctx takes the request, loop port ready and no other request
localparam int HostStartReseed = 14 + 3;
localparam int StopReseed = 2 + 3;

// Reseed handshakes and dump events as the interconnect shows them, in clocks of the watchdog count
typedef struct {
  longint clock;
  int     channel;
  int     gen;
  bit     stop;
} reseed_seen_t;

typedef struct {
  longint clock;
  int     channel;
  longint sample;
} dump_seen_t;

typedef struct {
  longint clock;
  int     channel;
  int     bits;
  int     slot;
} control_seen_t;

reseed_seen_t reseeds_seen[$];
dump_seen_t dumps_seen[$];
control_seen_t controls_seen[$];  // CONTROL writes as svr_ctx takes them

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    reseeds_seen.delete();
    dumps_seen.delete();
    controls_seen.delete();
  end else begin
    // svr_ctx takes its requests from the first register slice of svr_top
    if (u_dut.unit_req_valid[0] && u_dut.unit_req_ready[0] && u_dut.unit_req[0].write &&
        u_dut.unit_req[0].addr >= 20'h0_8000 && u_dut.unit_req[0].addr < 20'h0_8000 + 20'(Channels * 'h100) &&
        u_dut.unit_req[0].addr[7:0] == 8'h28)
      controls_seen.push_back('{clocks, int'((u_dut.unit_req[0].addr - 20'h0_8000) >> 8),
                                int'(u_dut.unit_req[0].wdata[2:0]), int'(u_dut.time_now.slot)});
    if (u_dut.reseed_valid && u_dut.reseed_ready)
      reseeds_seen.push_back('{clocks, int'(u_dut.reseed.channel), int'(u_dut.reseed.gen), u_dut.reseed.stop});
    for (int e = 0; e < Engines; e++)
      if (u_dut.engine_events[e].valid && u_dut.engine_events[e].dump)
        dumps_seen.push_back('{clocks, 3 * e + int'(u_dut.engine_events[e].slot),
                               longint'(u_dut.engine_events[e].sample)});
  end
end

// CONTROL writes as svr_ctx takes them, sampled on the falling edge, where cycle already
// holds the index of the rising edge that completes the transfer
longint take_cycle[Channels];

always @(negedge clk)
  if (rst_n === 1'b1 && origin >= 0 && u_dut.unit_req_valid[0] && u_dut.unit_req_ready[0] &&
      u_dut.unit_req[0].write && u_dut.unit_req[0].addr >= 20'h0_8000 &&
      u_dut.unit_req[0].addr < 20'h0_8000 + 20'(Channels * 'h100) && u_dut.unit_req[0].addr[7:0] == 8'h28) begin
    take_cycle[(u_dut.unit_req[0].addr - 20'h0_8000) >> 8] = cycle;
    svr_model_control_taken(cycle, int'((u_dut.unit_req[0].addr - 20'h0_8000) >> 8), int'(u_dut.unit_req[0].wdata));
  end

function automatic longint reseed_clock(int channel, int gen, bit stop = 1'b0);
  foreach (reseeds_seen[k])
    if (reseeds_seen[k].channel == channel && reseeds_seen[k].gen == (gen & 'hFF) && reseeds_seen[k].stop == stop)
      return reseeds_seen[k].clock;
  return -1;
endfunction

// The last CONTROL write of a channel with the given bits, as svr_ctx took it
function automatic control_seen_t last_control(int channel, int bits);
  for (int k = controls_seen.size() - 1; k >= 0; k--)
    if (controls_seen[k].channel == channel && controls_seen[k].bits == bits) return controls_seen[k];
  return '{-1, channel, bits, 0};
endfunction

function automatic longint control_clock(int channel, int bits);
  return last_control(channel, bits).clock;
endfunction

function automatic longint dump_clock_of(int channel, longint sample);
  foreach (dumps_seen[k])
    if (dumps_seen[k].channel == channel && dumps_seen[k].sample == sample) return dumps_seen[k].clock;
  return -1;
endfunction

// A short memory code at a chosen rate, loops open
function automatic chan_cfg_t short_code_config(logic [31:0] rate, logic [31:0] carrier = 32'h0123_4567);
  chan_cfg_t cfg;
  cfg = '{slot: 63, modulation: 1, band: 0, carr_inc: carrier, code_inc: rate, early_late: 1024, very: 2048,
          epoch_modulus: 'h0101, loop: 0};
  return cfg;
endfunction

task automatic write_start_sample(int channel, longint start, int chip = 100, logic [31:0] frac = '0);
  wr(chan_reg(channel, 'h18), start[31:0]);
  wr(chan_reg(channel, 'h1C), 32'(start[47:32]));
  wr(chan_reg(channel, 'h20), chip);
  wr(chan_reg(channel, 'h24), frac);
endtask

// CONTROL written at the first clock edge of a sample period
task automatic control_at(int channel, longint period, logic [31:0] value, output logic [1:0] resp);
  wait_period(period);
  reg_write(chan_reg(channel, 'h28), value, resp);
endtask

// The epoch of a channel count epochs after a known one, as the model predicts it
task automatic later_epoch(int channel, int count, inout longint epoch);
  for (int k = 0; k < count; k++) begin
    longint next;
    int tries = 0;
    wait_period(epoch + 1);
    do begin
      wait_model();
      next = svr_model_next_epoch(channel, epoch + 1);
      tries++;
    end while (next < 0 && tries < 100);
    if (next < 0) fail($sformatf("channel %0d has no epoch after sample %0d", channel, epoch));
    epoch = next;
  end
endtask

function automatic logic [31:0] status_bits(logic [31:0] status);
  return status & 32'h0000_FF07;
endfunction

task automatic expect_status(int channel, logic [2:0] bits, int gen, string what);
  logic [31:0] data;
  rd(chan_reg(channel, 'h2C), data);
  if (status_bits(data) !== ((32'(gen & 'hFF) << 8) | 32'(bits)))
    fail($sformatf("channel %0d STATUS %08h %s, expected bits %03b and generation %0d", channel, data, what, bits,
                   gen & 'hFF));
endtask

// Published record of a channel and sample, searched back from the last checked index
task automatic find_record(int ring, int channel, longint sample, int type_code, output int words[32],
                           output bit found);
  int unsigned entries = (1 << ring_log2[ring]) / ring_record[ring];
  found = 1'b0;
  for (int back = 1; back <= int'(entries) && back <= int'(ring_checked[ring]); back++) begin
    read_record(ring, ring_checked[ring] - 32'(back), words);
    if ((words[0] & 'hF) == type_code && ((words[0] >> 4) & 'hFF) == channel &&
        (longint'(words[2]) & 'hFFFF_FFFF) == (sample & 'hFFFF_FFFF)) begin
      found = 1'b1;
      return;
    end
  end
endtask

// REGISTERS
// Stage register fields, byte strobes, write-only and read-only registers of the channel
// and timebase blocks
task automatic test_ctx_registers();
  logic [31:0] data;
  logic [31:0] first_read;
  int offsets[11] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h34};
  logic [31:0] masks[11] = '{32'h0000_333F, '1, '1, 32'h1FFF_1FFF, 32'h0000_0331, 32'h0000_FFFF, '1,
                             32'h0000_FFFF, 32'h0000_3FFF, '1, 32'h0000_00FF};
  int probe[2] = '{0, Channels - 1};
  longint window_start;
  bring_up();

  // Stage registers through their field masks and byte strobes
  foreach (probe[p]) begin
    logic [31:0] written[11];
    for (int r = 0; r < 11; r++) begin
      written[r] = $urandom;
      wr(chan_reg(probe[p], offsets[r]), written[r]);
    end
    for (int r = 0; r < 11; r++) rd_expect(chan_reg(probe[p], offsets[r]), written[r] & masks[r]);
    for (int r = 0; r < 11; r++) begin
      logic [31:0] update = $urandom;
      logic [3:0] strb = 4'($urandom);
      logic [31:0] merged = written[r];
      for (int lane = 0; lane < 4; lane++) if (strb[lane]) merged[8*lane+:8] = update[8*lane+:8];
      wr(chan_reg(probe[p], offsets[r]), update, Okay, strb);
      rd_expect(chan_reg(probe[p], offsets[r]), merged & masks[r]);
    end
    rd_expect(chan_reg(probe[p], 'h2C), 0);
    rd_expect(chan_reg(probe[p], 'h40), 0);
    rd_expect(chan_reg(probe[p], 'h44), 0);
  end

  // Write-only registers read as zero, CONTROL with no bit or two bits
  foreach (probe[p]) begin
    rd_expect(chan_reg(probe[p], 'h28), 0);
    rd_expect(chan_reg(probe[p], 'h30), 0);
    rd_expect(chan_reg(probe[p], 'h38), 0);
    rd_expect(chan_reg(probe[p], 'h3C), 0);
    wr(chan_reg(probe[p], 'h28), 0);
    wr(chan_reg(probe[p], 'h28), 3, SlvErr);
    wr(chan_reg(probe[p], 'h28), 6, SlvErr);
    wr(chan_reg(probe[p], 'h28), 5, SlvErr);
    rd_expect(chan_reg(probe[p], 'h2C), 0);
  end
  rd(chan_reg(0, 'h48), data, SlvErr);
  wr(chan_reg(0, 'h7C), 1, SlvErr);

  // Timebase registers
  rd_expect(TicPeriod, 32736);
  rd_expect(TicCtrl, 0);
  rd_expect(TicSeq, 0);
  rd_expect(SlewDrops, 0);
  rd_expect(Overruns, 0);
  wr(TicPeriod, 32'h0000_0300, SlvErr, 4'b0010);
  rd_expect(TicPeriod, 32736);
  wr(TicPeriod, 1024);
  rd_expect(TicPeriod, 1024);
  wr(TicPeriod, 32'h0000_0800, Okay, 4'b0010);
  rd_expect(TicPeriod, 2048);
  wr(TicPeriod, 32736);
  wr(MeasEnLo, 32'hFFFF_FFFF);
  wr(MeasEnHi, 32'hFFFF_FFFF);
  rd_expect(MeasEnLo, 32'((64'(1) << Channels) - 1));
  rd_expect(MeasEnHi, 32'(((64'(1) << Channels) - 1) >> 32));
  wr(MeasEnLo, 0, Okay, 4'b0001);
  rd_expect(MeasEnLo, 32'((64'(1) << Channels) - 1) & 32'hFFFF_FF00);
  wr(MeasEnLo, 0);
  wr(MeasEnHi, 0);

  // The sample counter lies in the access window and runs on the period grid
  window_start = period_now();
  rd(20'h0_1000, first_read);
  if (longint'(first_read) < window_start || longint'(first_read) > period_now())
    fail($sformatf("SAMPLE_LO %0d outside the access window %0d to %0d", first_read, window_start, period_now()));
  rd_expect(20'h0_1004, 0);
  wait_clocks(300);
  rd(20'h0_1000, data);
  if (data - first_read < 100 || data - first_read > 140)
    fail($sformatf("SAMPLE_LO moved by %0d in about 110 sample periods", data - first_read));
endtask

// TIC
// The first TIC after an enable written in each of the three slots, two TICs each
task automatic test_ctx_tic_enable();
  logic [31:0] data;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, 32'h2000_0000, 14);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  wr(TicPeriod, 1024);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  u_host.order = 0;
  for (int round = 0; round < 6; round++) begin
    logic [31:0] first = ring_checked[1];
    do @(posedge clk); while ((cycle - origin) % 3 != round % 3);
    wr(TicCtrl, 1);
    wait_clocks(3 * 2048 + 3 * 200);
    wr(TicCtrl, 0);
    rd_expect(TicSeq, 2);
    check_ring(1);
    check_ring(0);
    if (ring_checked[1] - first != 32'(2 * Channels))
      fail($sformatf("enable %0d: %0d measurement records, expected %0d", round, ring_checked[1] - first,
                     2 * Channels));
  end
  final_ring(0);
  final_ring(1);
endtask

// STARTS AND ARMS
// The start lead on both sides of the boundary, then STATUS, arms and refusals through a
// start, a commit and a stop
task automatic test_ctx_start_arm();
  chan_cfg_t cfg;
  logic [1:0] resp;
  longint epoch, start, gen_clock;
  int gen;
  int boundary = -1;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  release_input();
  cfg = short_code_config(Bpsk10Rate);
  stage_channel(0, cfg);

  // Lead swept across StartLead, each accepted start stopped before its sample
  for (int lead = 60; lead <= 80; lead++) begin
    longint period = period_now() + 6;
    write_start_sample(0, period + lead);
    control_at(0, period, 1, resp);
    if (resp == Okay) begin
      if (boundary < 0) boundary = lead;
      wr(chan_reg(0, 'h28), 4);
    end else if (boundary >= 0) begin
      fail($sformatf("start with a lead of %0d refused after one of %0d was accepted", lead, boundary));
    end
  end
  $display("start lead: first accepted %0d samples after the CONTROL write began", boundary);
  if (boundary < 64 || boundary > 80) fail($sformatf("start lead boundary at %0d samples", boundary));

  // A waiting start: running and start pending, arm refused
  current_gen(0, gen);
  start = period_now() + 400;
  write_start_sample(0, start);
  wr(chan_reg(0, 'h28), 1);
  gen++;
  expect_status(0, 3'b101, gen, "after a start");
  wr(chan_reg(0, 'h28), 2, SlvErr);

  // The first epoch ends the start pending, then an arm and a second arm
  next_epoch(0, epoch);
  wait_period(epoch + 3);
  expect_status(0, 3'b001, gen, "after the first epoch");
  wr(chan_reg(0, 'h28), 2);
  expect_status(0, 3'b011, gen, "after an arm");
  wr(chan_reg(0, 'h28), 2, SlvErr);
  later_epoch(0, 1, epoch);
  wait_period(epoch + 30);
  gen++;
  gen_clock = reseed_clock(0, gen);
  if (gen_clock < 0) fail("no reseed of the commit seen");
  expect_status(0, 3'b001, gen, "after the commit's reseed");

  // A stop clears running and ends arms
  wr(chan_reg(0, 'h28), 4);
  gen++;
  expect_status(0, 3'b000, gen, "after a stop");
  wr(chan_reg(0, 'h28), 2, SlvErr);
  expect_status(0, 3'b000, gen, "after an arm of the stopped channel");
  run_and_check(20000, 10000);
  final_ring(0);
endtask

// A start is refused while an earlier start waits for a sample less than StartLead after
// the request
task automatic test_start_waiting();
  chan_cfg_t cfg;
  logic [1:0] resp;
  longint first, second, period;
  int gen;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  release_input();
  cfg = short_code_config(Bpsk10Rate);
  for (int c = 0; c < Channels; c++) stage_channel(c, cfg);

  // A waiting start far enough ahead is replaced
  first = period_now() + 3000;
  write_start_sample(0, first, 100);
  wr(chan_reg(0, 'h28), 1);
  second = first + 1500;
  write_start_sample(0, second, 50);
  control_at(0, first - 300, 1, resp);
  if (resp != Okay) fail("a start 300 samples before the waiting start's sample was refused");
  current_gen(0, gen);

  // Starts requested 30 and 12 samples before the waiting start's sample are refused
  write_start_sample(0, second + 600, 7);
  control_at(0, second - 30, 1, resp);
  if (resp != SlvErr) fail("a start 30 samples before the waiting start's sample was accepted");
  control_at(0, second - 12, 1, resp);
  if (resp != SlvErr) fail("a start 12 samples before the waiting start's sample was accepted");
  expect_status(0, 3'b101, gen, "after the refused starts");

  // The same on the last channel with a handful of leads, each far from its own lead
  if (Channels > 1) begin
    int last = Channels - 1;
    longint waiting = period_now() + 1000;
    write_start_sample(last, waiting, 20);
    wr(chan_reg(last, 'h28), 1);
    write_start_sample(last, waiting + 5000, 30);
    for (int gap = 58; gap > 0; gap -= 9) begin
      period = waiting - gap - 2;
      control_at(last, period, 1, resp);
      if (resp != SlvErr)
        fail($sformatf("channel %0d: a start written %0d samples before the waiting start's sample was accepted",
                       last, gap + 2));
    end
  end
  run_and_check(40000, 10000);
  final_ring(0);
endtask

// A start applied in the first clocks of a TIC sample reaches the TIC copy of every
// channel alike. Every channel gets starts with the same write offset from the TIC sample,
// swept over the clocks around it. The starts wait for a sample that never comes.
task automatic test_tic_start_split();
  localparam int Period = 1024;
  localparam int FirstOffset = -60;
  localparam int Offsets = 58;
  chan_cfg_t cfg;
  int outcome[Offsets][48];
  int words[32];
  bit found;
  longint tic, far;
  int seen_before = 0;
  int seen_after = 0;
  bring_up();
  u_host.order = 0;
  ring_setup(1, 32'h2000_0000, 16);
  load_random_code(63, 1000, 128);
  cfg = short_code_config(0, 0);
  far = period_now() + 4_000_000;
  for (int c = 0; c < Channels; c++) begin
    stage_channel(c, cfg);
    write_start_sample(c, far);
    wr(chan_reg(c, 'h28), 1);
  end

  // First TIC from its record
  wr(TicPeriod, Period);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  wr(TicCtrl, 1);
  wait_clocks(3 * Period + 600);
  check_ring(1);
  if (ring_checked[1] == 0) begin
    fail("no measurement record after the first TIC");
    return;
  end
  read_record(1, ring_checked[1] - 1, words);
  tic = longint'(words[2]) & 'hFFFF_FFFF;

  for (int offset = 0; offset < Offsets; offset++)
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] status;
      int gen_before;
      logic [1:0] resp;
      tic += Period;
      while (period_now() > tic - 100) tic += Period;
      rd(chan_reg(c, 'h2C), status);
      gen_before = int'(status[15:8]);
      while (cycle - origin < 3 * tic + FirstOffset + offset) @(posedge clk);
      reg_write(chan_reg(c, 'h28), 1, resp);
      if (resp != Okay) fail($sformatf("start of channel %0d near TIC %0d refused", c, tic));
      wait_period(tic + 400);
      check_ring(1);
      find_record(1, c, tic, 2, words, found);
      if (!found) begin
        fail($sformatf("no measurement record of channel %0d at TIC %0d", c, tic));
        outcome[offset][c] = -1;
      end else if (((words[0] >> 12) & 'hFF) == ((gen_before + 1) & 'hFF)) begin
        outcome[offset][c] = 1;
        seen_after++;
      end else if (((words[0] >> 12) & 'hFF) == gen_before) begin
        outcome[offset][c] = 0;
        seen_before++;
      end else begin
        fail($sformatf("channel %0d TIC %0d shows generation %0d, from %0d", c, tic, (words[0] >> 12) & 'hFF,
                       gen_before));
        outcome[offset][c] = -1;
      end
    end

  for (int offset = 0; offset < Offsets; offset++) begin
    string line = "";
    bit split = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      line = {line, $sformatf(" %0d", outcome[offset][c])};
      if (outcome[offset][c] != outcome[offset][0]) split = 1'b1;
    end
    if (split) fail($sformatf("start written %0d clocks from the TIC sample: TIC copy after it per channel:%s",
                              FirstOffset + offset, line));
  end
  $display("TIC copies: %0d before the start, %0d after it", seen_before, seen_after);
  if (seen_before == 0 || seen_after == 0) fail("the write offsets did not cross the TIC sample");
  final_ring(1);
endtask

// COMMIT EPOCH RESEEDS
// Channel 1 bump-jumps at every 16th live dump. Its commit falls on such a dump, once with
// the loop queue idle and once behind a dump of channel 0 issued one clock before the
// commit's engine event. The model follows the reseed it sees, so the records and
// SLEW_DROPS show the verdict, and the reseed must complete at the same clock from the
// event both times. The start reseeds are timed from the clock in which svr_ctx takes the
// CONTROL write, because the response waits for the engine's slot clock and so moves with
// the channel's slot.
task automatic test_commit_reseed();
  chan_cfg_t cfg;
  longint first, epoch, commit_epoch, aligned;
  longint offsets[2];
  longint start_offsets[2];
  logic [31:0] drops;
  int gen[2];
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  wr(LockSetBase + 20'h40, 1);
  wr(LockSetBase + 20'h44, 32'h0F00_0100);
  release_input();
  if (Channels < 2) begin
    fail("the commit reseed test needs two channels");
    return;
  end
  cfg = short_code_config(QuarterRate);
  cfg.modulation = 0;
  stage_channel(0, cfg);
  cfg.loop = 32'h0000_0100;
  cfg.carr_inc = 32'h0234_5678;
  stage_channel(1, cfg);

  // Channel 0 dumps half a code period after channel 1
  first = period_now() + 600;
  for (int c = 1; c >= 0; c--) begin
    write_start_sample(c, first + 256 * (1 - c), 0);
    wr(chan_reg(c, 'h28), 1);
    current_gen(c, gen[c]);
    start_offsets[c] = reseed_clock(c, gen[c]) - control_clock(c, 1);
    set_cmd_gen(c, gen[c]);
  end
  $display("start reseeds: %0d and %0d clocks after svr_ctx took the CONTROL write", start_offsets[1],
           start_offsets[0]);
  for (int c = 0; c < 2; c++)
    if (start_offsets[c] != HostStartReseed)
      fail($sformatf("start reseed of channel %0d completes %0d clocks after svr_ctx took the write, not %0d", c,
                     start_offsets[c], HostStartReseed));

  next_epoch(1, epoch);
  for (int round = 0; round < 2; round++) begin
    int words[32];
    bit found;
    longint event_clock, handshake;
    int new_gen;

    // Hold-off ends at the 16th live dump after a reseed, so the 17th jumps. The jump of
    // the first dump moves the third, and the epochs are regular from there to the 17th.
    longint target;
    if (round == 0) begin
      later_epoch(1, 16, epoch);
      target = epoch + 512;
    end else begin
      longint phase, retard;
      later_epoch(1, 2, epoch);
      target = svr_model_next_epoch(1, epoch + 15 * 512 - 256);

      // Channel 0 is held back until it dumps one sample before the commit epoch
      next_epoch(0, phase, 20);
      wait_period(phase + 3);
      retard = (target - 1 - phase) % 512;
      if (retard < 0) retard += 512;
      if (retard != 0) wr(chan_reg(0, 'h30), -(32'(retard) << 18));
      later_epoch(0, 2, phase);
      aligned = svr_model_next_epoch(0, target - 1);
      if (aligned != target - 1)
        fail($sformatf("channel 0 epoch at %0d, wanted %0d one sample before the commit epoch", aligned, target - 1));
      epoch = target - 512;
    end

    // Arm after the 16th dump, so the commit falls on the 17th
    wait_period(epoch + 3);
    wr(chan_reg(1, 'h28), 2);
    commit_epoch = epoch;
    later_epoch(1, 1, commit_epoch);
    if (commit_epoch != target) fail($sformatf("round %0d: commit epoch %0d, planned %0d", round, commit_epoch, target));
    wait_period(commit_epoch + 100);
    current_gen(1, new_gen);
    event_clock = dump_clock_of(1, commit_epoch);
    handshake = reseed_clock(1, new_gen);
    offsets[round] = handshake - event_clock;
    if (event_clock < 0 || handshake < 0) fail($sformatf("round %0d: commit event or reseed not seen", round));
    rd(SlewDrops, drops);
    wait_model();
    if (drops != 32'(svr_model_slew_drops()))
      fail($sformatf("round %0d: SLEW_DROPS %0d, model %0d", round, drops, svr_model_slew_drops()));
    check_ring(0);
    find_record(0, 1, commit_epoch, 1, words, found);
    $display("commit %0d at sample %0d: reseed %0d clocks after the engine event, dump %s, SLEW_DROPS %0d", round,
             commit_epoch, offsets[round], !found ? "not found" : words[22][27] ? "stale" : "live", drops);
    epoch = commit_epoch;
  end
  if (offsets[0] != offsets[1])
    fail($sformatf("commit reseeds complete %0d clocks after the event with the queue idle and %0d behind an entry",
                   offsets[0], offsets[1]));
  run_and_check(20000, 10000);
  final_ring(0);
endtask

// RESET IN A TIC DRAIN
task automatic test_ctx_reset_tic();
  logic [31:0] data;
  logic [1:0] resp;
  int waited = 0;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, 32'h2000_0000, 14);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  wr(TicPeriod, 1024);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  wr(TicCtrl, 1);
  while (!(m_axi_awvalid && m_axi_awaddr[31:28] == 4'h2) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited == 20000) fail("no measurement record burst to cut");
  apply_reset(1'b1, 9);

  // The first access goes to the timebase in the first clock the port can take it
  u_host.max_gap = 0;
  u_host.stall_pct = 0;
  u_host.read32(TicPeriod, data, resp);
  if (resp !== Okay || data !== 32736) fail($sformatf("first TIC_PERIOD read after reset: %0d, %08h", resp, data));
  rd_expect(TicCtrl, 0);
  rd_expect(TicSeq, 0);
  rd_expect(SlewDrops, 0);
  rd_expect(MeasEnLo, 0);
  for (int c = 0; c < Channels; c++) begin
    rd_expect(chan_reg(c, 'h2C), 0);
    rd_expect(chan_reg(c, 'h18), 0);
  end

  // A clean restart of channels and TICs
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, 32'h2000_0000, 14);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  wr(TicPeriod, 1024);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  wr(TicCtrl, 1);
  run_and_check(5 * 3 * 1024, 3 * 1024, 1'b1);
  final_ring(0);
  final_ring(1);
endtask

// TICs with commands between them: immediate words, a commit, host slews and a change of
// MEAS_EN, each written well away from epochs and TIC samples. Lock set 0 bump-jumps at
// every live dump, so loop slews run between the TICs as well.
task automatic test_ctx_tic_traffic();
  chan_cfg_t cfg;
  longint tic, epoch;
  int words[32];
  int gen;
  logic [31:0] drops;
  logic [31:0] data;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, 32'h2000_0000, 14);
  load_random_code(63, 1000, 128);
  load_random_code(62, 2000, 128);
  wr(LockSetBase, 1);
  wr(LockSetBase + 20'h04, 32'h0000_0100);
  release_input();
  start_fast_channels(Channels);
  wr(TicPeriod, 1024);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  wr(TicCtrl, 1);
  wait_clocks(3 * 1024 + 600);
  check_ring(1);
  if (ring_checked[1] == 0) begin
    fail("no measurement record after the first TIC");
    return;
  end
  read_record(1, ring_checked[1] - 1, words);
  tic = longint'(words[2]) & 'hFFFF_FFFF;
  for (int c = 0; c < Channels; c++) begin
    current_gen(c, gen);
    set_cmd_gen(c, gen);
  end

  for (int round = 0; round < 6; round++) begin
    int c = round % Channels;
    tic += 1024;
    while (period_now() > tic + 50) tic += 1024;
    wait_period(tic + 60);
    case (round)
      1: begin
        wr(chan_reg(c, 'h38), 32'h0155_5555);
        wr(chan_reg(c, 'h3C), Bpsk10Rate + 32'h0002_0000);
      end
      2: begin
        cfg = short_code_config(Bpsk10Rate - 32'h0004_0000, 32'h0333_3333);
        cfg.slot = 62;
        stage_channel(c, cfg);
        next_epoch(c, epoch);
        wait_period(epoch + 3);
        wr(chan_reg(c, 'h28), 2);
      end
      3: wr(MeasEnLo, 32'h5 & 32'((64'(1) << Channels) - 1));
      4: begin
        next_epoch(c, epoch);
        wait_period(epoch + 3);
        wr(chan_reg(c, 'h30), 32'sd3 <<< 18);
      end
      default: ;
    endcase
    check_ring(0);
    check_ring(1);
  end
  run_and_check(3 * 1024 * 2, 3 * 1024, 1'b1);
  rd(SlewDrops, drops);
  wait_model();
  if (drops != 32'(svr_model_slew_drops()))
    fail($sformatf("SLEW_DROPS %0d, model %0d", drops, svr_model_slew_drops()));
  rd(chan_reg(0, 'hC8), data);
  $display("SLEW_DROPS %0d, %0d jumps of channel 0", drops, data[31:24]);
  if (data[31:24] == 0) fail("channel 0 made no bump-jump");
  final_ring(0);
  final_ring(1);
endtask

// HANDOFF OVER A PENDING COMMIT
// Channel 0 runs a 10,000-chip code whose epochs are 320,000 samples apart and is armed
// right after its first epoch, so its commit still waits when the search hands a
// satellite to it. The handoff drops the commit.
task automatic test_handoff_commit();
  svr_rf_sat sat;
  search_cfg_t search;
  chan_cfg_t cfg;
  int words[16];
  bit started;
  longint epoch;
  int gen;
  logic [31:0] status;
  bring_up();
  search_setup();
  sat = add_satellite(0, SVR_RF_L1CA, 802, -1750.0, 50.0, 411.3);
  load_satellite_code(sat, 1, 40);
  load_random_code(2, 2000, 10000);
  release_input();
  wait_clocks(600);
  cfg = '{slot: 2, modulation: 0, band: 0, carr_inc: 32'h0123_4567, code_inc: 32'h0800_0000, early_late: 2048,
          very: 3072, epoch_modulus: 'h0101, loop: 0};
  stage_channel(0, cfg);
  start_channel(0, period_now() + 400, 9990, 0);
  current_gen(0, gen);
  next_epoch(0, epoch);
  wait_period(epoch + 3);
  expect_status(0, 3'b001, gen, "after the first epoch");
  cfg.carr_inc = 32'h0765_4321;
  stage_channel(0, cfg);
  wr(chan_reg(0, 'h28), 2);
  expect_status(0, 3'b011, gen, "after the arm");

  search = l1_search(1, 0);
  search_satellite(search, sat, words, started);
  if (!started) fail("the handoff onto the armed channel was not made");
  current_gen(0, gen);
  rd(chan_reg(0, 'h2C), status);
  if (status[1] || !status[0] || int'(status[15:8]) != gen)
    fail($sformatf("STATUS %08h after the handoff over a pending commit, generation %0d expected", status, gen));
  run_and_check(3 * 98208, 98208);
  final_ring(0);
endtask

// START AND STOP RESEED CLOCKS
// The three channels of engine 0 are started and stopped with the write taken at every
// phase of the sample period. The CONTROL response waits for the engine's slot clock, but
// the reseed keeps its place from the take of the request.
task automatic test_start_reseed_clock();
  chan_cfg_t cfg;
  int seen[3][3];
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  release_input();
  cfg = short_code_config(QuarterRate);
  for (int c = 0; c < 3; c++) stage_channel(c, cfg);
  seen = '{default: 0};

  for (int round = 0; round < 9; round++) begin
    for (int c = 0; c < 3; c++) begin
      control_seen_t take;
      longint reseed;
      longint answered;
      int gen;
      write_start_sample(c, period_now() + 4000, 0);
      repeat ((round + c) % 3) @(posedge clk);
      wr(chan_reg(c, 'h28), 1);
      answered = clocks;
      repeat (30) @(posedge clk);
      current_gen(c, gen);
      take = last_control(c, 1);
      reseed = reseed_clock(c, gen);
      if (take.clock < 0 || reseed < 0) fail($sformatf("channel %0d: start or its reseed not seen", c));
      else if (reseed - take.clock != HostStartReseed)
        fail($sformatf("channel %0d: start taken in slot %0d, reseed %0d clocks later, not %0d", c, take.slot,
                       reseed - take.clock, HostStartReseed));
      seen[c][take.slot]++;
      $display("channel %0d start taken in slot %0d: reseed %0d clocks after the take, %0d from the response", c,
               take.slot, reseed - take.clock, reseed - answered);

      wr(chan_reg(c, 'h28), 4);
      repeat (30) @(posedge clk);
      current_gen(c, gen);
      take = last_control(c, 4);
      reseed = reseed_clock(c, gen, 1'b1);
      if (take.clock < 0 || reseed < 0) fail($sformatf("channel %0d: stop or its reseed not seen", c));
      else if (reseed - take.clock != StopReseed)
        fail($sformatf("channel %0d: stop taken in slot %0d, reseed %0d clocks later, not %0d", c, take.slot,
                       reseed - take.clock, StopReseed));
    end
  end

  for (int c = 0; c < 3; c++)
    for (int slot = 0; slot < 3; slot++)
      if (seen[c][slot] == 0) fail($sformatf("channel %0d: no start taken in slot %0d", c, slot));
  $display("start and stop reseeds of channels 0 to 2 taken in every slot: %p", seen);
  run_and_check(20000, 10000);
  final_ring(0);
endtask

// TIC PERIOD WRITTEN WHILE RUNNING
// Each TIC is placed by the period in force at the TIC before it. Writes come early and
// late between two TICs, twice between the same two, refused, by one byte and unchanged.
task automatic collect_tics(logic [31:0] from, ref longint tics[$], ref int seqs[$]);
  for (logic [31:0] index = from; index != ring_checked[1]; index++) begin
    int words[32];
    longint sample;
    read_record(1, index, words);
    sample = longint'(words[2]) | (longint'(words[3] & 'hFFFF) << 32);
    if ((words[0] & 'hF) == 2 && (tics.size() == 0 || sample > tics[$])) begin
      tics.push_back(sample);
      seqs.push_back(words[10]);
    end
  end
endtask

task automatic test_tic_period_change();
  longint tics[$];
  int seqs[$];
  logic [31:0] in_force[$];  // TIC_PERIOD at each TIC
  logic [31:0] period = 1024;
  int rounds = 9;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, 32'h2000_0000, 14);
  load_random_code(63, 1000, 128);
  release_input();
  start_fast_channels(Channels);
  wr(TicPeriod, period);
  wr(MeasEnLo, 32'((64'(1) << Channels) - 1));
  wr(TicCtrl, 1);

  // Written before the first TIC, so it spaces the second from the first
  period = 2048;
  wr(TicPeriod, period);

  for (int round = 0; round < rounds; round++) begin
    longint next;
    int waited = 0;
    logic [31:0] from;

    // Next TIC, seen in its measurement records
    while (tics.size() <= round && waited < 40) begin
      from = ring_checked[1];
      wait_clocks(600);
      check_ring(0);
      check_ring(1);
      collect_tics(from, tics, seqs);
      waited++;
    end
    if (tics.size() <= round) begin
      fail($sformatf("no TIC seen in round %0d", round));
      return;
    end
    while (in_force.size() < tics.size()) in_force.push_back(period);
    next = tics[$] + longint'(in_force[$]);

    case (round)
      0: period = 1500;
      1: begin
        wait_period(next - 150);
        period = 1024;
      end
      2: begin
        wr(TicPeriod, 3000);
        wait_period(next - 150);
        period = 1300;
      end
      3: wr(TicPeriod, 1023, SlvErr);
      4: begin
        period = (period & 32'hFFFF_00FF) | 32'h0000_0800;
        wr(TicPeriod, 32'h0000_0800, Okay, 4'b0010);
      end
      5: wait_period(next - 150);
      6: period = 1024;
      default: ;
    endcase
    if (round != 3 && round != 4 && round < 7) wr(TicPeriod, period);
    if (period_now() >= next - 20) fail($sformatf("round %0d: period written too close to the TIC at %0d", round, next));
  end
  wr(TicCtrl, 0);
  rd_expect(TicSeq, 32'(seqs[$]));

  // Spacing of the TICs and their sequence, apart from the model
  for (int k = 1; k < tics.size(); k++) begin
    $display("TIC %0d at sample %0d, %0d after the last, period in force %0d", seqs[k], tics[k],
             tics[k] - tics[k-1], in_force[k-1]);
    if (tics[k] - tics[k-1] != longint'(in_force[k-1]))
      fail($sformatf("TIC %0d comes %0d samples after the last, expected %0d", seqs[k], tics[k] - tics[k-1],
                     in_force[k-1]));
    if (seqs[k] != seqs[k-1] + 1) fail($sformatf("TIC sequence %0d after %0d", seqs[k], seqs[k-1]));
  end
  if (seqs.size() == 0 || seqs[0] != 1) fail("the first TIC after the enable does not carry sequence 1");
  final_ring(0);
  final_ring(1);
endtask

// START FENCE
// Restarts of a live channel taken just before an epoch of the old use, or just before
// its commit epoch, so that the epoch falls between the take and the start's application.
// The model places these starts at their take. A commit epoch reported before the
// application raises the generation with the start, by two in all, and one after it is
// dropped with the armed commit.
task automatic control_at_clock(int channel, longint grid_clock, logic [31:0] value, longint latency,
                                output logic [1:0] resp, output longint taken);
  do @(negedge clk); while (cycle - origin < grid_clock - latency);
  if (cycle - origin != grid_clock - latency)
    fail($sformatf("channel %0d: CONTROL for clock %0d issued late", channel, grid_clock));
  take_cycle[channel] = -1;
  reg_write(chan_reg(channel, 'h28), value, resp);
  taken = take_cycle[channel] - origin;
endtask

task automatic test_start_fence();
  chan_cfg_t cfg;
  logic [1:0] resp;
  logic [31:0] status;
  longint issued, taken, latency, epoch;
  bring_up();
  u_host.order = 0;
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  load_random_code(62, 2000, 128);
  release_input();
  svr_model_exact_control(1);
  cfg = short_code_config(Bpsk10Rate);
  stage_channel(0, cfg);
  write_start_sample(0, period_now() + 100);
  wr(chan_reg(0, 'h28), 1);

  // Clocks from the issue of a CONTROL write to its take, with the port idle
  @(negedge clk);
  issued = cycle;
  take_cycle[0] = -1;
  wr(chan_reg(0, 'h28), 0);
  latency = take_cycle[0] - issued;
  $display("CONTROL taken %0d clocks after its issue", latency);
  if (take_cycle[0] < 0) begin
    fail("the CONTROL write was not seen at svr_ctx");
    return;
  end

  for (int trial = 0; trial < 9; trial++) begin
    int kind = trial % 3;  // 0 old epoch, 1 commit epoch before the application, 2 after it
    int offset = kind == 0 ? -8 + 3 * (trial / 3) : kind == 1 ? -5 + 3 * (trial / 3) : -40;
    int gen_before, gen_want;
    longint first;

    // The last start has passed its first epoch
    do begin
      wait_clocks(300);
      rd(chan_reg(0, 'h2C), status);
    end while (status[2]);
    next_epoch(0, first, 60);

    // An arm right after an epoch commits at the next one
    epoch = first;
    if (kind != 0) begin
      cfg = short_code_config(Bpsk10Rate - 32'(trial * 'h1_0000), 32'h0222_2222 + 32'(trial * 'h10_0000));
      cfg.slot = trial % 2 == 0 ? 62 : 63;
      stage_channel(0, cfg);
      wait_period(first + 3);
      wr(chan_reg(0, 'h28), 2);
      later_epoch(0, 1, epoch);
    end

    write_start_sample(0, epoch + 100, 20 + trial);
    rd(chan_reg(0, 'h2C), status);
    gen_before = int'(status[15:8]);
    gen_want = gen_before + (kind == 1 ? 2 : 1);
    control_at_clock(0, 3 * epoch + offset, 1, latency, resp, taken);
    if (resp != Okay) fail($sformatf("trial %0d: restart refused", trial));
    $display("trial %0d: restart taken %0d clocks from the start of epoch sample %0d%s", trial, taken - 3 * epoch,
             epoch, kind == 0 ? "" : " (commit epoch)");
    if (taken != 3 * epoch + offset)
      fail($sformatf("trial %0d: restart taken in clock %0d, wanted %0d", trial, taken, 3 * epoch + offset));
    expect_status(0, 3'b101, gen_want, $sformatf("after restart %0d", trial));
    rd_expect(chan_reg(0, 'h40), 0);
    check_ring(0);
  end
  run_and_check(6000, 3000);
  svr_model_exact_control(0);
  final_ring(0);
endtask

// SAMPLE COUNTER
// The low half read latches the high half. Bits 47:32 stay zero in any run, so the test
// holds the pair to the access window and the latch to its zero value, through writes,
// reads of SAMPLE_HI alone and a reset.
task automatic read_sample_pair(string what);
  logic [31:0] low, high;
  longint first_period = period_now();
  rd(SampleLo, low);
  if (longint'(low) < first_period || longint'(low) > period_now())
    fail($sformatf("%s: SAMPLE_LO %0d outside the access window %0d to %0d", what, low, first_period, period_now()));
  repeat ($urandom_range(3)) begin
    rd(SampleHi, high);
    if (high != 0) fail($sformatf("%s: SAMPLE_HI %08h", what, high));
  end
endtask

task automatic test_sample_hi_latch();
  logic [31:0] first, data;
  bring_up();
  read_sample_pair("first read");

  // Reads back to back and spread out, with the other timebase registers between them
  for (int k = 0; k < 20; k++) begin
    wait_clocks($urandom_range(60));
    if (k % 4 == 1) rd_expect(TicSeq, 0);
    read_sample_pair($sformatf("read %0d", k));
  end

  // Writes to the two read-only halves are ignored
  rd(SampleLo, first);
  wr(SampleLo, 32'hFFFF_FFFF);
  wr(SampleHi, 32'h0000_FFFF);
  rd_expect(SampleHi, 0);
  rd(SampleLo, data);
  if (data - first > 100) fail($sformatf("SAMPLE_LO %0d after the writes, %0d before", data, first));
  read_sample_pair("after the writes");

  // The counter starts again from zero after a reset
  wait_clocks(3000);
  apply_reset(1'b1);
  bring_up();
  read_sample_pair("after the reset");
endtask

// LOOP SLEW BEHIND A STOP
// Channel 0 bump-jumps at every live dump and is stopped at a sweep of delays after its
// first live dump, so the stop meets its jump slew before, during and after the slew's way
// through svr_ctx. A slew that meets the stop may be dropped or applied, and a dropped
// one is counted in SLEW_DROPS. The next start clears what an applied one left.
task automatic test_slew_behind_stop();
  localparam int Trials = 50;
  chan_cfg_t cfg;
  int gen;
  int dropped = 0;
  logic [31:0] drops;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  load_random_code(63, 1000, 128);
  wr(LockSetBase, 1);
  wr(LockSetBase + 20'h04, 32'h0000_0100);
  release_input();
  cfg = short_code_config(Bpsk10Rate);
  stage_channel(0, cfg);

  for (int trial = 0; trial < Trials; trial++) begin
    int delay = 2 + 4 * trial + trial % 3;
    int seen = dumps_seen.size();
    int waited = 0;
    longint dump = -1;
    logic [31:0] earlier;
    control_seen_t take;
    int certain, either;
    rd(SlewDrops, earlier);
    write_start_sample(0, period_now() + 100);
    wr(chan_reg(0, 'h28), 1);

    // First live dump of the new use
    while (dump < 0 && waited < 6000) begin
      @(posedge clk);
      waited++;
      for (int k = seen; k < dumps_seen.size(); k++) if (dumps_seen[k].channel == 0) dump = dumps_seen[k].clock;
    end
    if (dump < 0) begin
      fail($sformatf("trial %0d: no dump of channel 0", trial));
      return;
    end
    repeat (delay) @(posedge clk);
    wr(chan_reg(0, 'h28), 4);
    take = last_control(0, 4);

    // SLEW_DROPS within the model's certain drops and those that may go either way
    wait_clocks(600);
    current_gen(0, gen);
    rd(SlewDrops, drops);
    certain = svr_model_slew_drops();
    either = svr_model_slew_drops_either();
    if (int'(drops) < certain || int'(drops) > certain + either)
      fail($sformatf("trial %0d: SLEW_DROPS %0d, model %0d dropped and %0d either way", trial, drops, certain,
                     either));
    if (drops != earlier) dropped++;
    $display("trial %0d: stop taken %0d clocks after the dump, SLEW_DROPS %0d, model %0d and %0d either way",
             trial, take.clock - dump, drops, certain, either);
    check_ring(0);
  end
  if (dropped == 0 || dropped == Trials)
    fail($sformatf("the jump slew was dropped in %0d of %0d trials", dropped, Trials));
  if (svr_model_slew_drops_either() == 0) fail("no stop met a jump slew on its way");
  final_ring(0);
endtask

`SVR_TEST(ctx_registers)
`SVR_TEST(ctx_tic_enable)
`SVR_TEST(ctx_start_arm)
`SVR_TEST(start_waiting)
`SVR_TEST(tic_start_split)
`SVR_TEST(commit_reseed)
`SVR_TEST(ctx_reset_tic)
`SVR_TEST(ctx_tic_traffic)
`SVR_TEST(handoff_commit)
`SVR_TEST(start_reseed_clock)
`SVR_TEST(tic_period_change)
`SVR_TEST(sample_hi_latch)
`SVR_TEST(slew_behind_stop)
`SVR_TEST(start_fence)

// STOP AT THE FIRST EPOCH
// A start is stopped so that svr_ctx applies the stop in one of the clocks from ten before
// to one after the clock in which the engine event of the start's first (dry-run) epoch
// reaches the channel's bank. The engine takes the stop on either side of that epoch, and
// either way EPOCH and the next measurement record read both counts zero. The first trial
// stops well after the epoch and gives the clock of its event against the epoch sample.
localparam int FirstEpochChannel = 2;  // slot 2 of engine 0

longint bank_stop_clock = -1;
longint bank_first_clock = -1;

always @(negedge clk)
  if (rst_n === 1'b1 && origin >= 0) begin
    if (u_dut.u_ctx.g_bank[0].u_bank.op_valid_i[FirstEpochChannel] &&
        u_dut.u_ctx.g_bank[0].u_bank.op_i.op == svr_ctx_pkg::OpStop)
      bank_stop_clock = cycle - origin;
    if (u_dut.u_ctx.g_bank[0].u_bank.event_i.valid &&
        int'(u_dut.u_ctx.g_bank[0].u_bank.event_i.slot) == FirstEpochChannel &&
        u_dut.u_ctx.g_bank[0].u_bank.event_i.epoch && u_dut.u_ctx.g_bank[0].u_bank.event_i.committed)
      bank_first_clock = cycle - origin;
  end

task automatic test_stop_first_epoch();
  localparam int Period = 1024;
  localparam int FirstOffset = -10;
  localparam int Trials = 13;
  localparam int StartChip = 20;  // 432 samples to the dry-run epoch at a quarter chip per sample
  int c = FirstEpochChannel;
  chan_cfg_t cfg;
  logic [1:0] resp;
  logic [31:0] data;
  int words[32];
  bit found;
  longint tic, start, epoch, issued, latency, taken, wanted;
  longint event_offset = -1;
  longint stop_offset = -1;
  int runs = 0;
  bring_up();
  u_host.order = 0;
  ring_setup(0, 32'h1000_0000, 16);
  ring_setup(1, 32'h2000_0000, 16);
  load_random_code(63, 1000, 128);
  release_input();
  cfg = short_code_config(QuarterRate);
  cfg.epoch_modulus = 'h0514;
  stage_channel(c, cfg);

  // Clocks from the issue of a CONTROL write to its take, with the port idle
  @(negedge clk);
  issued = cycle;
  take_cycle[c] = -1;
  wr(chan_reg(c, 'h28), 0);
  latency = take_cycle[c] - issued;
  if (take_cycle[c] < 0) begin
    fail("the CONTROL write was not seen at svr_ctx");
    return;
  end

  // First TIC from its record
  wr(TicPeriod, Period);
  wr(MeasEnLo, 32'(1) << c);
  wr(TicCtrl, 1);
  wait_clocks(3 * Period + 600);
  check_ring(1);
  if (ring_checked[1] == 0) begin
    fail("no measurement record after the first TIC");
    return;
  end
  read_record(1, ring_checked[1] - 1, words);
  tic = longint'(words[2]) & 'hFFFF_FFFF;

  for (int trial = 0; trial < Trials; trial++) begin
    longint stop_at, record_tic;
    string seen;

    // Dry-run epoch halfway between two TICs
    start = tic + Period / 2 - 432;
    while (start < period_now() + 150) start += Period;
    write_start_sample(c, start, StartChip);
    wr(chan_reg(c, 'h28), 1);
    wait_period(start + 1);
    next_epoch(c, epoch, 20);
    if (epoch != start + 432) fail($sformatf("trial %0d: dry-run epoch in sample %0d, start %0d", trial, epoch, start));
    bank_first_clock = -1;
    bank_stop_clock = -1;

    if (trial == 0) begin
      wait_period(epoch + 3);
      event_offset = bank_first_clock - 3 * epoch;
      stop_at = 3 * (epoch + 100);
      control_at_clock(c, stop_at, 4, latency, resp, taken);
      wait_clocks(20);
      stop_offset = bank_stop_clock - taken;
      $display("first epoch event at the bank %0d clocks from the epoch sample, stop applied %0d clocks after its take",
               event_offset, stop_offset);
      if (bank_first_clock < 0 || bank_stop_clock < 0) begin
        fail("the first epoch's event or the stop was not seen at the bank");
        return;
      end
    end else begin
      wanted = FirstOffset + trial - 1;
      stop_at = 3 * epoch + event_offset + wanted;
      control_at_clock(c, stop_at - stop_offset, 4, latency, resp, taken);
      wait_period(epoch + 4);
      if (bank_stop_clock != stop_at)
        fail($sformatf("trial %0d: stop applied in clock %0d, wanted %0d", trial, bank_stop_clock, stop_at));
      if (bank_first_clock >= 0 && bank_first_clock != 3 * epoch + event_offset)
        fail($sformatf("trial %0d: first epoch event in clock %0d, expected %0d", trial, bank_first_clock,
                       3 * epoch + event_offset));
      seen = bank_first_clock < 0 ? "not run" : "run";
      if (bank_first_clock >= 0) runs++;
      $display("trial %0d: stop applied %0d clocks from the first epoch's event, epoch %s", trial, wanted, seen);
    end
    if (resp != Okay) fail($sformatf("trial %0d: stop refused", trial));

    // Counts in EPOCH and in the record of the next TIC
    rd(chan_reg(c, 'h40), data);
    if (data[15:0] != 0) fail($sformatf("trial %0d: EPOCH %04h after the stop", trial, data[15:0]));
    record_tic = tic;
    while (record_tic <= stop_at / 3) record_tic += Period;
    wait_period(record_tic + 400);
    check_ring(0);
    check_ring(1);
    find_record(1, c, record_tic, 2, words, found);
    if (!found) fail($sformatf("trial %0d: no measurement record at TIC %0d", trial, record_tic));
    else if (words[3][31:16] != 0)
      fail($sformatf("trial %0d: record counts primary %0d, secondary %0d", trial, words[3][23:16], words[3][31:24]));
    tic = record_tic;
  end
  $display("dry-run epoch run before the stop in %0d of %0d trials", runs, Trials - 1);
  if (runs == 0 || runs == Trials - 1) fail("the stops did not cross the dry-run epoch");
  final_ring(0);
  final_ring(1);
endtask

`SVR_TEST(stop_first_epoch)
