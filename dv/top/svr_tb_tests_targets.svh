// TARGET RUNS
// Every live dump of a target run is written to a file with its code error against the RF
// truth, and target_check.py decides the target from that file at the end of the run.
localparam longint SamplesPerMs = 32736;
localparam int ClocksPerMs = 98208;
localparam real BocErrorLsb = BpskErrorLsb / 3.0;  // slope of the BOC(1,1) peak is three times steeper

int target_file = 0;
string target_path;
longint target_from = 0;  // first dump sample written

function automatic void target_record(int channel, longint sample, int words[32], real error);
  target_follow(channel, sample, error);
  if (target_file == 0 || sample < target_from) return;
  $fwrite(target_file, "dump %0d %0d %.7f %0d %0d %0d\n", channel, sample, error, (words[26] >>> 16) & 'hFFFF,
          (words[0] >>> 24) & 'hF, (words[22] >>> 26) & 1);
endfunction

task automatic target_open(string kind);
  if (!$value$plusargs("target_dump=%s", target_path)) target_path = {test_name, ".target"};
  target_file = $fopen(target_path, "w");
  if (target_file == 0) fail($sformatf("target dump %s not opened", target_path));
  else $fwrite(target_file, "kind %s\n", kind);
endtask

task automatic target_param(string name, real value);
  if (target_file != 0) $fwrite(target_file, "param %s %.9g\n", name, value);
endtask

task automatic target_trial(int channel, int side, longint start);
  if (target_file != 0) $fwrite(target_file, "trial %0d %0d %0d\n", channel, side, start);
endtask

// The check runs once the last records are checked against the model. The C/N0 part gives
// a verdict line of its own (CN0 <test> PASS or FAIL), kept out of the test's verdict so that
// the test list can excuse a C/N0 miss alone.
task automatic target_close(bit target_part = 1'b1, bit cn0_part = 1'b0);
  string script;
  if (target_file == 0) return;
  $fclose(target_file);
  target_file = 0;
  if (!$value$plusargs("target_check=%s", script)) begin
    fail("no +target_check script, so the target is not decided");
    if (cn0_part) $display("CN0 %s FAIL no +target_check script", test_name);
    return;
  end
  if (target_part && $system($sformatf("python3 %s target %s", script, target_path)) != 0)
    fail($sformatf("target_check.py on %s", target_path));
  if (cn0_part && $system($sformatf("python3 %s cn0 %s %s", script, target_path, test_name)) != 0) begin
    fail($sformatf("target_check.py did not decide the C/N0 on %s", target_path));
    $display("CN0 %s FAIL not decided", test_name);
  end
endtask

// A channel on an RF satellite with its loops closed, started chip_offset off the true phase
// with the true Doppler. SinBOC(1,1) channels use E and L at 1/8 chip and VE and VL at the
// side peaks.
task automatic target_start(int channel, svr_rf_sat sat, int slot, longint start, real chip_offset,
                            logic [31:0] loops);
  chan_cfg_t cfg = bpsk1_config(sat, slot);
  int chip;
  logic [31:0] frac;
  real phase;
  if (sat.modulation == SVR_RF_BOC11) begin
    cfg.modulation = 2;
    cfg.early_late = 512;
    cfg.very = 2048;
  end
  cfg.loop = loops;
  stage_channel(channel, cfg);
  truth_start(sat, 0, start, chip, frac);
  phase = chip + frac / 4294967296.0 + chip_offset;
  if (phase < 0) phase += sat.code_length;
  if (phase >= sat.code_length) phase -= sat.code_length;
  split_phase(phase, chip, frac);
  start_channel(channel, start, chip, frac);
  truth_sat[channel] = sat;
  truth_band[channel] = 0;
endtask

// Three satellites of one modulation and C/N0, one per channel and code slot. The code
// Doppler of the three has no common period with the sample rate or with each other.
function automatic void target_scene(output svr_rf_sat sat[3], input bit boc, input real cn0);
  real doppler[3] = '{1234.56, -2718.28, 3141.59};
  for (int k = 0; k < 3; k++) begin
    sat[k] = add_satellite(0, SVR_RF_L1CA, 200 + k, doppler[k], cn0, 37.0 + 311.3 * k);
    sat[k].carrier_phase0 = 0.11 + 0.29 * k;
    if (boc) begin
      sat[k].modulation = SVR_RF_BOC11;
      sat[k].commit();
    end
  end
endfunction

// The band noise is drawn again from the test seed, so runs of one scene differ in noise
task automatic target_bring_up(svr_rf_sat sat[3], longint run_clocks);
  svr_rf_band band = u_rf.band(0);
  clock_limit = run_clocks + 4_000_000;
  bring_up();
  band.seed = mix64({32'(seed), 32'h5EED});
  band.restart();
  ring_setup(0, 32'h1000_0000, 16);
  for (int k = 0; k < 3; k++) load_satellite_code(sat[k], k, 40 * k);
endtask

// CODE NOISE AND C/N0
// Three channels track their satellites from the true phase with a PLL3 of 15 Hz and a
// carrier-aided DLL2 of the given noise bandwidth (dot product, 1 ms). The code error of
// every dump after the settling time goes to the check.
localparam real NoiseSettleMs = 50.0;
localparam real NoiseRunMs = 200.0;

// Lengths can be changed with +target_settle_ms and +target_run_ms, for example to run the
// requirement's length outside the test list.
task automatic code_noise_run(string kind, bit boc, real cn0, real dll_hz, real settle_ms, real run_ms);
  svr_rf_sat sat[3];
  longint start;
  longint run_clocks;
  void'($value$plusargs("target_settle_ms=%f", settle_ms));
  void'($value$plusargs("target_run_ms=%f", run_ms));
  run_clocks = longint'(run_ms * ClocksPerMs);
  target_scene(sat, boc, cn0);
  target_bring_up(sat, run_clocks);
  write_loop_set(1, 1.0e-3, 15.0, 0.0, dll_hz, boc ? BocErrorLsb : BpskErrorLsb);
  release_input();
  wait_clocks(600);
  start = period_now() + 600;
  for (int k = 0; k < 3; k++) target_start(k, sat[k], k, start, 0.0, loop_word(1'b1, 1, 0));
  target_from = start + longint'(settle_ms * SamplesPerMs);
  target_open(kind);
  target_param("boc", boc);
  target_param("cn0", cn0);
  target_param("bl", dll_hz);
  target_param("spacing", boc ? 0.25 : 1.0);
  target_param("t", 1.0e-3);
  target_param("start", start);
  target_param("from", target_from);
  run_and_check(int'(run_clocks), 10 * ClocksPerMs);
  final_ring(0);
  target_close(kind == "noise", 1'b1);
  for (int c = 0; c < 3; c++) check_prompt_power(c);
endtask

task automatic test_noise_bpsk1_40();
  code_noise_run("noise", 1'b0, 40.0, 20.0, NoiseSettleMs, NoiseRunMs);
endtask

task automatic test_noise_bpsk1_45();
  code_noise_run("noise", 1'b0, 45.0, 20.0, NoiseSettleMs, NoiseRunMs);
endtask

task automatic test_noise_boc11_40();
  code_noise_run("noise", 1'b1, 40.0, 20.0, NoiseSettleMs, NoiseRunMs);
endtask

task automatic test_noise_boc11_45();
  code_noise_run("noise", 1'b1, 45.0, 20.0, NoiseSettleMs, NoiseRunMs);
endtask

// C/N0 at 35 dB-Hz with the narrow DLL, which keeps the prompt loss from code jitter small
task automatic test_cn0_35();
  code_noise_run("cn0", 1'b0, 35.0, 2.0, 100.0, 250.0);
endtask

`SVR_TEST(noise_bpsk1_40)
`SVR_TEST(noise_bpsk1_45)
`SVR_TEST(noise_boc11_40)
`SVR_TEST(noise_boc11_45)
`SVR_TEST(cn0_35)

// SIDE PEAKS
// SinBOC(1,1) satellites at 40 dB-Hz, bump-jumping on in lock set 1 at its reset settings
// (R 16, J 8, D 1, H 2). Each channel runs trials one after another on its own satellite,
// restarted at a new sample. A side trial starts half a chip early or late and ends once
// three dumps in a row are within a quarter chip of the truth, or after 100 ms. A main-peak
// trial starts on the truth and runs 200 ms.
localparam int SideTrials = 40;
localparam int MainTrials = 3;

int target_near[3];         // dumps in a row near the truth since the trial start
longint target_started[3];  // start sample of the running trial

function automatic void target_follow(int channel, longint sample, real error);
  if (channel >= 3 || sample <= target_started[channel]) return;
  if (error < 0.25 && error > -0.25) target_near[channel]++;
  else target_near[channel] = 0;
endfunction

task automatic peak_trials(bit side, int trials, real trial_ms);
  svr_rf_sat sat[3];
  int started = 0;
  int finished = 0;
  bit busy[3] = '{default: 1'b0};
  longint limit;
  void'($value$plusargs("target_trials=%d", trials));
  void'($value$plusargs("target_trial_ms=%f", trial_ms));
  limit = longint'(trial_ms * SamplesPerMs);
  target_scene(sat, 1'b1, 40.0);
  target_bring_up(sat, longint'((trials / 3 + 1) * (trial_ms + 2.0) * ClocksPerMs));
  write_loop_set(1, 1.0e-3, 15.0, 0.0, 2.0, BocErrorLsb);
  wr(LockSetBase + 'h40, 1);
  release_input();
  wait_clocks(600);
  truth_limit = 0.8;
  target_from = 0;
  target_open(side ? "side" : "main");
  target_param("limit", limit);
  while (finished < trials) begin
    for (int c = 0; c < 3; c++) begin
      bit done = busy[c] && (period_now() - target_started[c] > limit + SamplesPerMs ||
                             (side && target_near[c] >= 3));
      if (done) begin
        busy[c] = 1'b0;
        finished++;
      end
      if (!busy[c] && started < trials) begin
        int offset = side ? (started % 2 == 0 ? 1 : -1) : 0;
        longint start = period_now() + 400;
        target_start(c, sat[c], c, start, 0.5 * offset, loop_word(1'b1, 1, 1));
        target_started[c] = start;
        target_near[c] = 0;
        target_trial(c, offset, start);
        busy[c] = 1'b1;
        started++;
      end
    end
    run_and_check(2 * ClocksPerMs, 2 * ClocksPerMs);
  end
  final_ring(0);
  target_close();
endtask

task automatic test_side_peaks();
  peak_trials(1'b1, SideTrials, 100.0);
endtask

task automatic test_main_peak();
  peak_trials(1'b0, MainTrials, 200.0);
endtask

`SVR_TEST(side_peaks)
`SVR_TEST(main_peak)
