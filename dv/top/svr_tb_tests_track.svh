// TRACKING WITH HARDWARE LOOPS
localparam logic [19:0] LoopSetBase = 20'h0_4000;
localparam real IntegratorLsb = SampleRate / 1152921504606846976.0;  // Hz or chip/s of 2^-28 word
localparam real CarrierErrorLsb = 1.0 / 65536.0;  // cycle
localparam real BpskErrorLsb = 1.0 / 8192.0;  // chip, dot product on a BPSK(1) triangle
localparam real L1AidRatio = 268435456.0 / 1540.0;

function automatic logic [31:0] gain_word(real value);
  return 32'(longint'($floor(value + 0.5)));
endfunction

// Coefficient set of an FLL-assisted 3rd-order PLL and a carrier-aided 2nd-order DLL, from
// the continuous loops at dump period t. Bandwidths are noise bandwidths in Hz.
task automatic write_loop_set(int set, real t, real pll_hz, real fll_hz, real dll_hz,
                              real dll_lsb = BpskErrorLsb, real aid = L1AidRatio,
                              logic [31:0] ctrl = 0);
  real wp = pll_hz / 0.7845;
  real wf = fll_hz / 0.53;
  real wd = dll_hz / 0.53;
  real carrier = CarrierErrorLsb / IntegratorLsb;
  real code = dll_lsb / IntegratorLsb;
  logic [19:0] base = LoopSetBase + 20'(set * 'h40);
  wr(base + 'h00, ctrl);
  wr(base + 'h04, gain_word(2.4 * wp * carrier));
  wr(base + 'h08, gain_word(1.1 * wp * wp * t * carrier));
  wr(base + 'h0C, gain_word(wp * wp * wp * t * t * carrier));
  wr(base + 'h10, gain_word(1.414 * wf * carrier));
  wr(base + 'h14, gain_word(wf * wf * t * carrier));
  wr(base + 'h18, gain_word(1.414 * wd * code));
  wr(base + 'h1C, gain_word(wd * wd * t * code));
  wr(base + 'h20, gain_word(aid));
endtask

function automatic logic [31:0] loop_word(bit hardware, int coef_set, int lock_set);
  return 32'(hardware) | (32'(coef_set) << 4) | (32'(lock_set) << 8);
endfunction

// Starts a channel the way firmware would after a search: code phase and Doppler off the
// truth by the given amounts, code rate from the same Doppler
task automatic start_off_truth(int channel, svr_rf_sat sat, int slot, longint start, real chip_offset,
                               real hz_offset, logic [31:0] loops, int band = 0);
  chan_cfg_t cfg = bpsk1_config(sat, slot, band);
  int chip;
  logic [31:0] frac;
  real phase;
  cfg.carr_inc = carrier_word(sat.if_hz + sat.doppler_hz + hz_offset);
  cfg.code_inc = code_word(sat.chip_ticks * ChipRate + (sat.doppler_hz + hz_offset) / sat.carrier_ratio);
  cfg.loop = loops;
  stage_channel(channel, cfg);
  truth_start(sat, band, start, chip, frac);
  phase = chip + frac / 4294967296.0 + chip_offset;
  if (phase < 0) phase += sat.code_length;
  if (phase >= sat.code_length) phase -= sat.code_length;
  split_phase(phase, chip, frac);
  start_channel(channel, start, chip, frac);
  truth_sat[channel] = sat;
  truth_band[channel] = band;
endtask

// TRUTH AFTER SETTLING
// The harness calls track_record for every live dump of a channel with an RF truth. From
// track_settled on, the code error and the carrier word of every update are held to the
// limits below, and from track_locked on every dump must show phase and code lock.
longint track_settled = 0;
longint track_locked = 0;
real track_code_limit = 0.0;     // chips, 0 for none
real track_carrier_limit = 0.0;  // Hz, 0 for none
real track_code_worst = 0.0;
real track_carrier_worst = 0.0;
int track_settled_dumps = 0;
int track_locked_dumps = 0;
int track_unlocked_dumps = 0;
int track_updates = 0;
longint track_first_lock = -1;  // first dump of the last run of phase-locked dumps

function automatic void track_record(int channel, longint sample, int words[32], real code_error);
  svr_rf_sat sat = truth_sat[channel];
  longint rf_index = sample - DfeLatency + rf_offset[truth_band[channel]];
  if (!words[0][24]) track_first_lock = -1;
  else if (track_first_lock < 0) track_first_lock = sample;
  if (track_locked != 0 && sample >= track_locked) begin
    track_locked_dumps++;
    if (!words[0][24] || !words[0][25]) track_unlocked_dumps++;
  end
  if (track_settled == 0 || sample < track_settled) return;
  track_settled_dumps++;
  if (code_error > track_code_worst) track_code_worst = code_error;
  if (track_code_limit != 0.0 && code_error > track_code_limit)
    fail($sformatf("channel %0d dump at sample %0d: code %.4f chips off the truth after settling", channel,
                   sample, code_error));
  if (words[0][29]) begin
    real hz = real'(int'(words[23])) * SampleRate / 4294967296.0;
    real error = hz - sat.carrier_freq(rf_index);
    if (error < 0) error = -error;
    track_updates++;
    if (error > track_carrier_worst) track_carrier_worst = error;
    if (track_carrier_limit != 0.0 && error > track_carrier_limit)
      fail($sformatf("channel %0d dump at sample %0d: carrier word %.2f Hz off the truth after settling", channel,
                     sample, error));
  end
endfunction

task automatic report_tracking(int channel, longint start);
  logic [31:0] status;
  rd(chan_reg(channel, 'h2C), status);
  $display("channel %0d after settling: %0d dumps, %0d updates, worst code %.4f chips, worst carrier %.2f Hz",
           channel, track_settled_dumps, track_updates, track_code_worst, track_carrier_worst);
  $display("channel %0d phase lock held from %.1f ms after the start, %0d of %0d dumps unlocked after %.1f ms",
           channel, track_first_lock < 0 ? -1.0 : (track_first_lock - start) / 32736.0, track_unlocked_dumps,
           track_locked_dumps, (track_locked - start) / 32736.0);
  if (track_settled_dumps == 0 || track_locked_dumps == 0) fail("no dump after settling");
  if (track_updates < track_settled_dumps) fail($sformatf("%0d updates for %0d dumps", track_updates, track_settled_dumps));
  if (track_unlocked_dumps != 0) fail($sformatf("%0d dumps without phase and code lock", track_unlocked_dumps));
  if (!status[16]) fail("STATUS[16] hardware loops clear");
  if (!status[17]) fail("STATUS[17] phase lock clear at the end");
  if (!status[18]) fail("STATUS[18] code lock clear at the end");
endtask

// BPSK(1) pull-in and tracking
// An L1 C/A channel started 0.24 chip and 150 Hz off an RF satellite at 45 dB-Hz, in directions
// taken from the seed, pulls in with the FLL and tracks a Doppler ramp of 100 Hz/s with jerk on
// the PLL. The wide PLL shortens the transient that the FLL pull-in leaves in the rate integrator.
task automatic test_track_hw_bpsk1();
  svr_rf_sat sat;
  longint start;
  clock_limit = 20_000_000;
  bring_up();
  sat = add_satellite(0, SVR_RF_L1CA, 11, 1234.5, 45.0, 100.25);
  sat.doppler_rate = 100.0;
  sat.doppler_jerk = 40.0;
  ring_setup(0, 32'h1000_0000, 16);
  load_satellite_code(sat, 0, 0);
  write_loop_set(1, 1.0e-3, 60.0, 40.0, 20.0);
  release_input();
  wait_clocks(600);
  start = period_now() + 400;
  truth_limit = 0.3;
  start_off_truth(0, sat, 0, start, seed[0] ? -0.24 : 0.24, seed[1] ? -150.0 : 150.0, loop_word(1'b1, 1, 0));
  track_settled = start + 120 * 32736;
  track_locked = start + 130 * 32736;
  track_code_limit = 0.08;
  track_carrier_limit = 25.0;
  run_and_check(160 * 98208, 20 * 98208);
  final_ring(0);
  check_prompt_power(0);
  report_tracking(0, start);
endtask

`SVR_TEST(track_hw_bpsk1)

// ALL CHANNELS IN ONE SAMPLE
// Fast channels with hardware loops, as start_fast_channels starts them
task automatic start_fast_loops(int count, logic [31:0] loops, int slot = 63, longint start = -1,
                                int chip = 100);
  chan_cfg_t cfg;
  cfg = '{slot: slot, modulation: 1, band: 0, carr_inc: 32'h0123_4567, code_inc: Bpsk10Rate,
          early_late: 1024, very: 2048, epoch_modulus: 'h0101, loop: loops};
  if (start < 0) start = period_now() + 400 + 40 * count;
  for (int c = 0; c < count; c++) begin
    cfg.carr_inc = 32'h0123_4567 + 32'(c * 'h1_0000);
    stage_channel(c, cfg);
    start_channel(c, start, chip, 0);
  end
endtask

// Every channel of the build dumps in one sample with its loops closed, into a ring left
// full, so the records of whole bursts are dropped and counted
task automatic test_loop_burst_full_ring();
  logic [31:0] status, lost;
  bring_up();
  sb_on[0] = 1'b1;
  ring_setup(0, 32'h4000_0000, 12);
  load_random_code(63, 1000, 128);
  write_loop_set(2, 410.0 / SampleRate, 200.0, 100.0, 50.0, BpskErrorLsb / 10.0, 0.0);
  release_input();
  start_fast_loops(Channels, loop_word(1'b1, 2, 1));

  // The ring fills on the first bursts and stays full
  wait_clocks(12 * 1230 + 3000);
  rd(ring_reg(0, 'h24), status);
  if (!status[2]) fail("STATUS[2] full is clear on a ring left unread");
  rd(ring_reg(0, 'h20), lost);
  if (lost < Channels) fail($sformatf("LOST %0d after several bursts into a full ring", lost));
  check_ring(0, 1'b0);

  // Reading makes room again
  wr(ring_reg(0, 'h14), ring_checked[0]);
  run_and_check(8 * 1230, 1230);
  final_ring(0);
  if (latency_count < 6 * Channels) fail($sformatf("only %0d loop updates", latency_count));
  if (latency_worst < 47 * 8) fail($sformatf("worst loop latency %0d, so no burst of every channel", latency_worst));
endtask

`SVR_TEST(loop_burst_full_ring)

// SOFTWARE AND HARDWARE LOOPS
// Firmware loop of a software-mode channel: immediate words from the satellite's Doppler now
task automatic firmware_words(int channel, svr_rf_sat sat, real hz_offset = 0.0);
  longint rf_index = period_now() - DfeLatency + rf_offset[truth_band[channel]];
  real doppler = sat.doppler(rf_index) + hz_offset;
  wr(chan_reg(channel, 'h38), carrier_word(sat.if_hz + doppler));
  wr(chan_reg(channel, 'h3C), code_word(sat.chip_ticks * ChipRate + doppler / sat.carrier_ratio));
endtask

// Stages the words in force and new loop settings, and arms a commit
task automatic commit_loops(int channel, svr_rf_sat sat, int slot, logic [31:0] carr_inc, logic [31:0] code_inc,
                            logic [31:0] loops);
  chan_cfg_t cfg = bpsk1_config(sat, slot);
  cfg.carr_inc = carr_inc;
  cfg.code_inc = code_inc;
  cfg.loop = loops;
  stage_channel(channel, cfg);
  wr(chan_reg(channel, 'h28), 2);
endtask

// One channel in software mode beside two with hardware loops, then a commit that swaps the
// modes of channels 0 and 1
task automatic test_loop_mode_mix();
  svr_rf_sat sat[3];
  int gen;
  longint epoch;
  logic [31:0] carr, code;
  real doppler;
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  for (int k = 0; k < 3; k++) begin
    sat[k] = add_satellite(0, SVR_RF_L1CA, 31 + k, -1800.0 + 1500.0 * k, 46.0, 200.5 + 170.0 * k);
    sat[k].doppler_rate = 20.0 * (k - 1);
    load_satellite_code(sat[k], k, 40 * k);
  end
  write_loop_set(1, 1.0e-3, 40.0, 20.0, 20.0);
  release_input();
  wait_clocks(600);
  start_off_truth(0, sat[0], 0, period_now() + 500, 0.02, 0.0, loop_word(1'b1, 1, 0));
  start_off_truth(1, sat[1], 1, period_now() + 500, 0.02, 0.0, loop_word(1'b0, 0, 0));
  start_off_truth(2, sat[2], 2, period_now() + 500, 0.02, 0.0, loop_word(1'b1, 1, 0));
  next_epoch(1, epoch);
  current_gen(1, gen);
  set_cmd_gen(1, gen);
  current_gen(0, gen);
  set_cmd_gen(0, gen);

  // Firmware steers channel 1, and channel 0 refuses immediate words
  for (int k = 0; k < 12; k++) begin
    wait_clocks(70000);
    firmware_words(1, sat[1]);
    wr(chan_reg(0, 'h38), 32'h0100_0000, SlvErr);
    check_ring(0);
  end

  // Swap the modes at the next epochs: channel 0 keeps its last update, channel 1 its words
  rd(chan_reg(0, 'h88), carr);
  rd(chan_reg(0, 'h8C), code);
  commit_loops(0, sat[0], 0, carr, code, loop_word(1'b0, 0, 0));
  doppler = sat[1].doppler(period_now() - DfeLatency + rf_offset[0]);
  commit_loops(1, sat[1], 1, carrier_word(sat[1].if_hz + doppler), code_word(ChipRate + doppler / sat[1].carrier_ratio),
               loop_word(1'b1, 1, 0));
  wait_clocks(3 * 98208);
  current_gen(0, gen);
  set_cmd_gen(0, gen);
  current_gen(1, gen);
  set_cmd_gen(1, gen);
  for (int k = 0; k < 12; k++) begin
    wait_clocks(70000);
    firmware_words(0, sat[0]);
    wr(chan_reg(1, 'h3C), 32'h0100_0000, SlvErr);
    check_ring(0);
  end
  final_ring(0);
  for (int c = 0; c < 3; c++) check_prompt_power(c);
endtask

`SVR_TEST(loop_mode_mix)
