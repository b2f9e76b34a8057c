// SEARCH AND HANDOFF
import "DPI-C" function void svr_search_init(int fft_log2_max);
import "DPI-C" function int svr_search_check(input int words[16], longint read_cycle, output int started);
import "DPI-C" function int svr_search_refusals();
import "DPI-C" function int svr_search_reason();
import "DPI-C" function int svr_search_accepted();
import "DPI-C" function int svr_search_dump(string path);

localparam logic [19:0] AcqBase = 20'h0_3000;
localparam logic [19:0] SubCode = AcqBase + 20'h000;
localparam logic [19:0] SubCoh = AcqBase + 20'h004;
localparam logic [19:0] SubStart = AcqBase + 20'h008;
localparam logic [19:0] SubStop = AcqBase + 20'h00C;
localparam logic [19:0] SubStep = AcqBase + 20'h010;
localparam logic [19:0] SubSig = AcqBase + 20'h014;
localparam logic [19:0] SubInv = AcqBase + 20'h018;
localparam logic [19:0] SubTest = AcqBase + 20'h01C;
localparam logic [19:0] SubHandoff = AcqBase + 20'h020;
localparam logic [19:0] SubArms = AcqBase + 20'h024;
localparam logic [19:0] SubCarr = AcqBase + 20'h028;
localparam logic [19:0] SubRate = AcqBase + 20'h02C;
localparam logic [19:0] SubAid = AcqBase + 20'h030;
localparam logic [19:0] SubMargin = AcqBase + 20'h034;
localparam logic [19:0] Submit = AcqBase + 20'h040;
localparam logic [19:0] Refusals = AcqBase + 20'h044;
localparam logic [19:0] AcqStatus = AcqBase + 20'h048;
localparam logic [19:0] Reason = AcqBase + 20'h04C;
localparam logic [19:0] AcqRecords = AcqBase + 20'h050;
localparam logic [31:0] SearchRingBase = 32'h2000_0000;

typedef struct {
  int          slot;
  int          modulation;
  int          band;
  bit          sinboc;
  bit          data;
  int          rate;
  int          period_ms;
  int          coh_ms;
  int          ncoh;
  bit          half;
  int          first;
  int          last;
  int          step;
  logic [31:0] test;
  bit          handoff;
  int          channel;
  logic [31:0] arms;
  logic [31:0] carr;
  logic [31:0] code_rate;
  logic [31:0] aid;
  int          margin;
} search_cfg_t;

// L1 C/A over +-10 kHz in 1 kHz rows, handing off to a channel
function automatic search_cfg_t l1_search(int slot, int channel);
  search_cfg_t cfg;
  cfg = '{slot: slot, modulation: 0, band: 0, sinboc: 0, data: 0, rate: 0, period_ms: 1, coh_ms: 1, ncoh: 1,
          half: 0, first: -10, last: 10, step: 1, test: 32'h0000_8020, handoff: 1, channel: channel,
          arms: 32'h0C00_0800, carr: 0, code_rate: 32'h0800_0000, aid: 32'h002A_8E4C, margin: 2048};
  return cfg;
endfunction

task automatic stage_search(search_cfg_t cfg);
  wr(SubCode, 32'(cfg.slot) | (32'(cfg.modulation) << 8) | (32'(cfg.band) << 12) | (32'(cfg.sinboc) << 13) |
              (32'(cfg.data) << 14) | (32'(cfg.rate) << 16) | (32'(cfg.period_ms) << 20));
  wr(SubCoh, 32'(cfg.coh_ms) | (32'(cfg.ncoh) << 8) | (32'(cfg.half) << 16));
  wr(SubStart, 32'(cfg.first) & 32'hFFFF);
  wr(SubStop, 32'(cfg.last) & 32'hFFFF);
  wr(SubStep, 32'(cfg.step));
  wr(SubTest, cfg.test);
  wr(SubHandoff, 32'(cfg.channel) | (32'(cfg.handoff) << 8));
  wr(SubArms, cfg.arms);
  wr(SubCarr, cfg.carr);
  wr(SubRate, cfg.code_rate);
  wr(SubAid, cfg.aid);
  wr(SubMargin, 32'(cfg.margin));
endtask

// RECORD RESPONSES
// Every burst uses ID 0, so write responses come back in address order. The clock of
// each search ring response is kept for the search-time figures.
logic [31:0] aw_queue[$];
longint search_response_clock[$];

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    aw_queue.delete();
  end else begin
    if (m_axi_awvalid && m_axi_awready) aw_queue.push_back(m_axi_awaddr);
    if (m_axi_bvalid && m_axi_bready && aw_queue.size() != 0) begin
      logic [31:0] addr;
      addr = aw_queue.pop_front();
      if (addr >= SearchRingBase && addr < SearchRingBase + 32'h0100_0000) search_response_clock.push_back(cycle);
    end
  end
end

// SEARCH RECORDS
int search_records = 0;
real search_worst_code = 0.0;  // chips
real search_worst_doppler = 0.0;  // Hz

task automatic search_setup();
  svr_search_init(FftLog2Max);
  ring_setup(0, 32'h1000_0000, 16);
  svr_model_mask(0, 3, 32'hFFFF_0000);
  ring_setup(2, SearchRingBase, 12);
  search_response_clock.delete();
endtask

// Waits for the next search record, checks it against the model and returns it
task automatic next_search_record(output int words[16], output bit started, input longint limit = 6_000_000);
  logic [31:0] published;
  int record[32];
  int handed;
  longint waited = 0;
  do begin
    wait_clocks(48);
    waited += 48;
    rd(ring_reg(2, 'h10), published);
  end while (published == ring_checked[2] && waited < limit);
  if (published == ring_checked[2]) begin
    fail($sformatf("no search record after %0d clocks", waited));
    started = 1'b0;
    return;
  end
  read_record(2, ring_checked[2], record);
  foreach (words[k]) words[k] = record[k];
  if (svr_search_check(words, cycle, handed) != 0) fail($sformatf("search record %0d differs from the model",
                                                                   ring_checked[2]));
  started = handed != 0;
  ring_checked[2]++;
  wr(ring_reg(2, 'h14), ring_checked[2]);
  search_records++;
  // NumPy recomputes the model's spectra and peak row of every search
  if ($test$plusargs("search_dump")) begin
    string path;
    string script;
    void'($value$plusargs("search_dump=%s", path));
    path = $sformatf("%s.%0d", path, search_records);
    if (svr_search_dump(path) == 0) fail($sformatf("search dump %s not written", path));
    else if ($value$plusargs("search_check=%s", script) && $system($sformatf("python3 %s %s", script, path)) != 0)
      fail($sformatf("NumPy check of search %0d failed", search_records));
  end
endtask

// The handoff against the RF truth: the start phase, which the channel uses from Ts + 1, and
// the Doppler estimate. The code limit is one and a half resampled samples, the half sample of
// the peak's grid and one sample that noise may move it by. The Doppler limit is half a row
// unless a tighter one is given.
// The error of the peak's lag and its fraction is also taken out of the start phase error. What is
// left comes from the elapsed time and the code rate, and must stay within a quarter of an input
// sample, so a start phase taken one sample off shows.
task automatic check_handoff_truth(int words[16], svr_rf_sat sat, int band, int coh_ms, real doppler_limit = 0.0,
                                   int rate = 0, int period_ms = 1);
  longint ts = {16'h0, words[11][15:0], words[10]};
  longint t_cap = ts - longint'(unsigned'(words[10] - words[15]));
  real phase = real'(words[11][29:16]) + real'(unsigned'(words[12])) / 4294967296.0;
  longint rf_index = ts + 1 - longint'(DfeLatency) + rf_offset[band];
  real code_error = wrap_chips(phase - sat.code_phase(rf_index), sat.code_length);
  real row = real'(1 << (13 + $clog2(period_ms) + rate));
  real lag = real'(words[3][15:0]) + real'(signed'(words[8][31:24])) / 128.0;
  real lag_phase = -lag * sat.code_length / row;
  real lag_error = wrap_chips(lag_phase - sat.code_phase(t_cap - longint'(DfeLatency) + rf_offset[band]),
                              sat.code_length);
  real elapsed_error = wrap_chips(code_error - lag_error, sat.code_length);
  real doppler = real'(signed'(words[9])) / 4096.0 * 1000.0 / coh_ms;
  real doppler_error = doppler - sat.doppler(rf_index);
  real code_limit = 1.5 * sat.chip_ticks * ChipRate / (8.192e6 * (1 << rate));
  real elapsed_limit = 0.25 * sat.chip_ticks / 32.0;
  $display("handoff: Ts %0d start %.4f chips, true %.4f, error %.4f chips (lag %.4f, elapsed %.4f); Doppler %.1f Hz, true %.1f, error %.1f Hz",
           ts, phase, sat.code_phase(rf_index), code_error, lag_error, elapsed_error, doppler, sat.doppler(rf_index),
           doppler_error);
  if (elapsed_error > elapsed_limit || elapsed_error < -elapsed_limit)
    fail($sformatf("handoff start phase %.4f chips off beyond the peak's own lag error, limit %.4f", elapsed_error,
                   elapsed_limit));
  if (code_error < 0) code_error = -code_error;
  if (doppler_error < 0) doppler_error = -doppler_error;
  if (code_error > search_worst_code) search_worst_code = code_error;
  if (doppler_error > search_worst_doppler) search_worst_doppler = doppler_error;
  if (code_error > code_limit)
    fail($sformatf("handoff start phase %.4f chips from the true code phase at Ts", code_error));
  if (doppler_limit == 0.0) doppler_limit = 500.0 / coh_ms;
  if (doppler_error > doppler_limit)
    fail($sformatf("handoff Doppler %.1f Hz from the true Doppler, limit %.1f Hz", doppler_error, doppler_limit));
endtask

// Sample of the last input that the capture of a record used, from T_cap and the count
function automatic longint capture_last_sample(int words[16], longint near, int count, int rate);
  longint t_cap = near - longint'(unsigned'(32'(near) - words[15]));
  longint step = rate == 0 ? 64'h3_FF00_0000 : rate == 1 ? 64'h1_FF80_0000 : 64'h0_FFC0_0000;
  return t_cap + 8 + ((64'h400_0000 + longint'(count - 1) * step) >>> 32);
endfunction

// Capture count of a search in resampled samples
function automatic int capture_count(search_cfg_t cfg);
  int m = 13 + $clog2(cfg.coh_ms) + cfg.rate;
  int n = 13 + $clog2(cfg.period_ms) + cfg.rate;
  int count = cfg.ncoh * (1 << m) > (1 << m) + (1 << n) ? cfg.ncoh * (1 << m) : (1 << m) + (1 << n);
  return count > (2 << FftLog2Max) ? 2 << FftLog2Max : count;
endfunction

// Clocks to the write response of the last search record from T_cap, the first stored
// sample, and from the last captured sample
longint search_from_last;
longint search_from_cap;

task automatic search_times(search_cfg_t cfg, int words[16]);
  longint near = period_now();
  longint t_cap = near - longint'(unsigned'(32'(near) - words[15]));
  longint last = capture_last_sample(words, near, capture_count(cfg), cfg.rate);
  longint response;
  search_from_last = -1;
  search_from_cap = -1;
  wait_clocks(200);
  if (search_response_clock.size() == 0) begin
    fail("no write response seen for the search record");
    return;
  end
  response = search_response_clock[$];
  search_response_clock.delete();
  search_from_last = response - (origin + 3 * last);
  search_from_cap = response - (origin + 3 * t_cap);
  $display("search time: %0d clocks (%.3f ms) from T_cap, %0d clocks (%.3f ms) from the last captured sample",
           search_from_cap, search_from_cap * 10.182e-6, search_from_last, search_from_last * 10.182e-6);
endtask

// One search on a satellite, its record checked, the handoff held against the truth
task automatic search_satellite(search_cfg_t cfg, svr_rf_sat sat, output int words[16], output bit started);
  stage_search(cfg);
  wr(Submit, 1);
  next_search_record(words, started);
  search_times(cfg, words);
  if (cfg.handoff && words[0][22] && !started)
    fail($sformatf("search of slot %0d: handoff attempted but not accepted", cfg.slot));
  if (words[0][22]) check_handoff_truth(words, sat, cfg.band, cfg.coh_ms, 0.0, cfg.rate, cfg.period_ms);
  // Dumps of the channel's previous use leave the model before the truth changes hands.
  if (started) begin
    check_ring(0);
    truth_sat[cfg.channel] = sat;
    truth_band[cfg.channel] = cfg.band;
  end
endtask

// L1 C/A searches at three C/N0 and Doppler values with handoffs, then tracking
task automatic test_search_l1();
  svr_rf_sat sat[3];
  real doppler[3] = '{3210.0, -6780.0, 8120.0};
  real cn0[3] = '{50.0, 46.0, 43.0};
  int words[16];
  bit started;
  int handed = 0;
  bring_up();
  search_setup();
  for (int k = 0; k < 3; k++) begin
    sat[k] = add_satellite(0, SVR_RF_L1CA, 300 + k, doppler[k], cn0[k], 97.3 + 311.0 * k);
    load_satellite_code(sat[k], k, 40 * k);
  end
  release_input();
  wait_clocks(600);
  for (int k = 0; k < 3; k++) begin
    search_cfg_t cfg = l1_search(k, k);
    if (k == 1) cfg.half = 1'b1;
    if (k == 2) cfg.ncoh = 2;
    search_satellite(cfg, sat[k], words, started);
    if (k == 0 && !words[0][22]) fail($sformatf("search %0d at %.0f dB-Hz made no handoff", k, cn0[k]));
    handed += int'(started);
    check_ring(0);
  end
  run_and_check(4 * 98208, 98208);
  final_ring(0);
  for (int c = 0; c < 3; c++) if (truth_sat[c] != null) check_prompt_power(c);
  $display("search: %0d records, worst handoff error %.4f chips and %.1f Hz", search_records, search_worst_code,
           search_worst_doppler);
  if (truth_count < 4) fail($sformatf("only %0d dumps after the handoffs checked against the RF truth", truth_count));
endtask
`SVR_TEST(search_l1)

// Doppler offsets across a bin at 48 and 45 dB-Hz. The handoff frequency must fall inside
// the first loop's pull-in range of 1/(4T).
task automatic test_search_bin_offsets();
  svr_rf_sat sat[4];
  real offset[4] = '{0.0, 0.25, 0.5, 0.75};
  int words[16];
  bit started;
  bring_up();
  search_setup();
  for (int k = 0; k < 4; k++) begin
    real doppler = (k % 2 == 0 ? 1.0 : -1.0) * (1000.0 * (2 + 2 * k) + 1000.0 * offset[k]);
    sat[k] = add_satellite(0, SVR_RF_L1CA, 400 + k, doppler, k < 2 ? 48.0 : 45.0, 55.5 + 240.0 * k);
    load_satellite_code(sat[k], k, 40 * k);
  end
  release_input();
  wait_clocks(600);
  for (int k = 0; k < 4; k++) begin
    search_cfg_t cfg = l1_search(k, 0);
    cfg.handoff = 1'b0;
    cfg.ncoh = 2;
    search_satellite(cfg, sat[k], words, started);
    if (!words[0][20]) fail($sformatf("search of satellite %0d at %.0f dB-Hz: ratio test failed", k,
                                       sat[k].cn0_dbhz));
    else check_handoff_truth(words, sat[k], 0, 1, 250.0);
  end
  $display("search: %0d records, worst handoff error %.4f chips and %.1f Hz", search_records, search_worst_code,
           search_worst_doppler);
endtask

// SUBMIT RULES
typedef struct {
  string what;
  int    field;  // 0 SUB_CODE, 1 SUB_COH, 2 SUB_START, 3 SUB_STOP, 4 SUB_STEP, 5 SUB_HANDOFF
  logic [31:0] value;
  logic [31:0] reason;  // rule bits that must be set, 0 for a legal search
  bit    exact;         // REASON is compared with the model
} submit_case_t;

// A submit with one field changed from a legal single-row search
task automatic try_submit(submit_case_t test_case, ref int accepted);
  logic [19:0] addr[6] = '{SubCode, SubCoh, SubStart, SubStop, SubStep, SubHandoff};
  search_cfg_t cfg = l1_search(0, 0);
  logic [31:0] refusals_before, refusals_after, reason, error;
  logic [1:0] resp;
  cfg.first = 3;
  cfg.last = 3;
  cfg.handoff = 1'b0;
  stage_search(cfg);
  wr(addr[test_case.field], test_case.value);
  if (test_case.field == 2) wr(SubStop, test_case.value);
  rd(Refusals, refusals_before);
  wr(ErrorReg, 32'h8);
  reg_write(Submit, 1, resp);
  rd(Refusals, refusals_after);
  rd(Reason, reason);
  rd(ErrorReg, error);
  if (test_case.reason == 0) begin
    if (resp != Okay) fail($sformatf("legal submit (%s) answered %0d", test_case.what, resp));
    else accepted++;
    if (refusals_after != refusals_before) fail($sformatf("legal submit (%s) moved REFUSALS", test_case.what));
  end else begin
    if (resp != SlvErr) fail($sformatf("submit with %s answered %0d", test_case.what, resp));
    if (refusals_after[15:0] != refusals_before[15:0] + 1 || refusals_after[31:16] != refusals_before[31:16])
      fail($sformatf("submit with %s: REFUSALS %08h after %08h", test_case.what, refusals_after, refusals_before));
    if ((reason & test_case.reason) != test_case.reason)
      fail($sformatf("submit with %s: REASON %04h lacks %04h", test_case.what, reason, test_case.reason));
    if (!error[3]) fail($sformatf("submit with %s: ERROR[3] clear", test_case.what));
  end
  wait_model();
  if (refusals_after !== 32'(svr_search_refusals())) fail($sformatf("REFUSALS %08h, model %08h", refusals_after, svr_search_refusals()));
  if (test_case.reason != 0 && test_case.exact && reason !== 32'(svr_search_reason()))
    fail($sformatf("submit with %s: REASON %04h, model %04h", test_case.what, reason, svr_search_reason()));
endtask

// Refused submits at each limit of the build's legal set, legal searches at the row limits
// and a full queue
task automatic test_search_refusals();
  submit_case_t cases[$];
  int accepted = 0;
  int refused_full = 0;
  int words[16];
  bit started;
  logic [31:0] status, data;
  logic [1:0] resp;
  int half = 1 << 12;  // 2^(m-1) at m = 13
  bring_up();
  search_setup();
  for (int k = 0; k < 2; k++) load_random_code(k, 40 * k, 1023);
  load_random_code(2, 100, 10230);
  release_input();
  if (Bands == 1) cases.push_back('{"band 1", 0, 32'h0010_1000, 32'h1, 1});
  cases.push_back('{"rate 3", 0, 32'h0013_0000, 32'h2, 0});
  cases.push_back('{"code period 3 ms", 0, 32'h0030_0000, 32'h4, 1});
  cases.push_back('{"code period 2 ms over coh_ms 1", 0, 32'h0020_0002, 32'h8, 1});
  cases.push_back('{"rate 1 (2^14 points)", 0, 32'h0011_0000, 32'h20, 1});
  cases.push_back('{"BPSK(10) at rate 0", 0, 32'h0010_0100, 32'h200, 1});
  cases.push_back('{"coh_ms 3", 1, 32'h0000_0103, 32'h8, 0});
  cases.push_back('{"coh_ms 2 (2^14 points)", 1, 32'h0000_0102, 32'h20, 1});
  cases.push_back('{"ncoh 0", 1, 32'h0000_0001, 32'h10, 1});
  cases.push_back('{"ncoh 3", 1, 32'h0000_0301, 32'h40, 1});
  cases.push_back('{"ncoh 9", 1, 32'h0000_0901, 32'h50, 1});
  cases.push_back('{"ncoh 2 with half-bin rows", 1, 32'h0001_0201, 32'h40, 1});
  cases.push_back('{"start row below -2^(m-1)", 2, 32'(-half - 1) & 32'hFFFF, 32'h80, 1});
  cases.push_back('{"stop row at 2^(m-1)", 3, 32'(half), 32'h80, 1});
  cases.push_back('{"start above stop", 3, 32'(2), 32'h80, 1});
  cases.push_back('{"row step 0", 4, 0, 32'h80, 1});
  cases.push_back('{"handoff to a missing channel", 5, 32'h100 | 32'(Channels), 32'h100, 1});
  cases.push_back('{"ncoh 2", 1, 32'h0000_0201, 0, 1});
  cases.push_back('{"ncoh 1 with half-bin rows", 1, 32'h0001_0101, 0, 1});
  cases.push_back('{"first row at -2^(m-1)", 2, 32'(-half) & 32'hFFFF, 0, 1});
  cases.push_back('{"last row at 2^(m-1) - 1", 2, 32'(half - 1), 0, 1});
  cases.push_back('{"10,230-chip code, abandoned", 0, 32'h0010_0002, 0, 1});
  foreach (cases[k]) try_submit(cases[k], accepted);

  // Records of the legal ones, in submit order
  for (int k = 0; k < accepted; k++) next_search_record(words, started);
  if (words[0][30] !== 1'b1) fail("the search of a 10,230-chip code over 8,192-sample rows was not abandoned");

  // A full queue: one runs, four wait, the next is refused
  begin
    search_cfg_t cfg = l1_search(0, 0);
    cfg.handoff = 1'b0;
    cfg.first = 1;
    cfg.last = 1;
    stage_search(cfg);
  end
  accepted = 0;
  for (int k = 0; k < 7; k++) begin
    reg_write(Submit, 1, resp);
    if (resp == Okay) accepted++;
    else refused_full++;
    if (k < 4 && resp != Okay) fail($sformatf("submit %0d into a queue of at most %0d answered SLVERR", k, k));
  end
  rd(AcqStatus, status);
  rd(Refusals, data);
  rd(Reason, status);
  $display("full queue: %0d of 7 back-to-back submits accepted", accepted);
  if (accepted < 4 || accepted > 5) fail($sformatf("%0d of 7 back-to-back submits accepted, 4 queued and at most one running expected",
                                    accepted));
  if (data[31:16] != 16'(refused_full)) fail($sformatf("REFUSALS[31:16] is %0d after %0d full-queue refusals",
                                                      data[31:16], refused_full));
  if (status !== 32'h8000) fail($sformatf("REASON %08h after a full-queue refusal", status));
  for (int k = 0; k < accepted; k++) next_search_record(words, started);
  rd_expect(AcqRecords, 32'(search_records), 32'hFFFF);
  rd_expect(AcqStatus, 32'(svr_search_accepted() & 'hFF) << 16, 32'h00FF_01FF);
endtask

// ncoh = 2: the search time bounds the frame schedule, so a gap between frames shows
task automatic test_search_ncoh2();
  svr_rf_sat sat;
  search_cfg_t cfg;
  int words[16];
  bit started;
  longint frames;
  bring_up();
  search_setup();
  sat = add_satellite(0, SVR_RF_L1CA, 500, -2470.0, 44.0, 812.6);
  load_satellite_code(sat, 5, 200);
  release_input();
  wait_clocks(600);
  cfg = l1_search(5, 1);
  cfg.ncoh = 2;
  cfg.first = -8;
  cfg.last = 8;
  search_satellite(cfg, sat, words, started);
  // Signal frames, rows of ncoh frames, the two aligned frames, five rows and the recomputed
  // row, with one pipeline latency at each of the four points where a stage waits for the last.
  frames = 2 * 8192 + 17 * 2 * 8192 + 2 * 8192 + 5 * 8192 + 2 * 8192 + 4 * 8238;
  if (search_from_last > frames + frames / 10 + 2000)
    fail($sformatf("ncoh 2 search took %0d clocks after the capture, bound %0d", search_from_last,
                   frames + frames / 10 + 2000));
  if (started) begin
    run_and_check(3 * 98208, 98208);
    final_ring(0);
    check_prompt_power(1);
  end
endtask

// A handoff onto a channel that tracks another satellite
task automatic test_search_handoff_live();
  svr_rf_sat old_sat, new_sat;
  search_cfg_t cfg;
  int words[16];
  bit started;
  bring_up();
  search_setup();
  old_sat = add_satellite(0, SVR_RF_L1CA, 800, 1500.0, 48.0, 333.3);
  new_sat = add_satellite(0, SVR_RF_L1CA, 801, -2750.0, 50.0, 901.7);
  load_satellite_code(old_sat, 0, 0);
  load_satellite_code(new_sat, 1, 40);
  release_input();
  wait_clocks(600);
  start_on_satellite(0, old_sat, 0, period_now() + 400);
  run_and_check(2 * 98208, 98208);
  cfg = l1_search(1, 0);
  search_satellite(cfg, new_sat, words, started);
  if (!started) fail("the handoff onto the tracking channel was not made");
  run_and_check(4 * 98208, 98208);
  final_ring(0);
  check_prompt_power(0);
endtask

// L1 C/A in 4 ms blocks, four code periods each, so the rows take every fourth bin and
// the handoff spans several code periods
task automatic test_search_periods();
  svr_rf_band rf_band = u_rf.band(0);
  svr_rf_sat sat;
  search_cfg_t cfg;
  int words[16];
  bit started;
  bring_up();

  // Noise from the test seed, so each seed meets its own realization
  rf_band.seed = mix64({32'(seed), 32'h5EA7});
  rf_band.restart();
  search_setup();
  sat = add_satellite(0, SVR_RF_L1CA, 900, 1234.0, 45.0, 612.4);
  load_satellite_code(sat, 3, 64);
  release_input();
  wait_clocks(600);

  // Diagnostic: a plain start on the truth, optionally offset in 1/1000 chip, in place of the search
  if ($test$plusargs("plain_start")) begin
    int offset = 0;
    int at = 0;
    void'($value$plusargs("plain_start=%d", offset));
    void'($value$plusargs("plain_start_at=%d", at));
    while (period_now() < longint'(at)) wait_clocks(3000);
    start_on_satellite(2, sat, 3, period_now() + 2000, real'(offset) / 1000.0);
    run_and_check(4 * 98208, 98208);
    final_ring(0);
    check_prompt_power(2);
    return;
  end

  cfg = l1_search(3, 2);
  cfg.coh_ms = 4;
  search_satellite(cfg, sat, words, started);
  if (!started) fail("the 4 ms L1 C/A search made no handoff");

  // Diagnostic: plain starts beside the handoff, on the truth and at an offset in 1/1000 chip
  if ($test$plusargs("plain_beside")) begin
    int offset = 0;
    longint start = period_now() + 2000;
    void'($value$plusargs("plain_beside=%d", offset));
    start_on_satellite(0, sat, 3, start);
    start_on_satellite(1, sat, 3, start, real'(offset) / 1000.0);
  end

  run_and_check(4 * 98208, 98208);
  final_ring(0);
  check_prompt_power(2);
  if ($test$plusargs("plain_beside")) begin
    check_prompt_power(0);
    check_prompt_power(1);
  end
endtask

// A reset of the block and its memory port while one search runs and two wait in the queue.
// The first access reads the search STATUS, and a search submitted afterwards must be the
// only record, with tag and sequence 0.
task automatic test_reset_search();
  svr_rf_sat sat;
  search_cfg_t cfg;
  logic [31:0] status;
  int words[16];
  bit started;
  int polls = 0;
  bring_up();
  search_setup();
  sat = add_satellite(0, SVR_RF_L1CA, 940, 2100.0, 48.0, 433.1);
  load_satellite_code(sat, 2, 0);
  release_input();
  wait_clocks(600);
  cfg = l1_search(2, 0);
  cfg.handoff = 1'b0;
  cfg.first = -2;
  cfg.last = 2;
  stage_search(cfg);
  for (int k = 0; k < 3; k++) wr(Submit, 1);
  do begin
    rd(AcqStatus, status);
    polls++;
  end while (!(status[8] && status[2:0] == 3'd2) && polls < 2000);
  if (!(status[8] && status[2:0] == 3'd2)) fail($sformatf("search STATUS %08h, one running and two queued expected", status));
  apply_reset(1'b1, 9);
  u_host.max_gap = 0;
  u_host.stall_pct = 0;
  rd_expect(AcqStatus, 0);
  rd_expect(AcqRecords, 0);
  rd_expect(ring_reg(2, 'h10), 0);

  // A search from scratch
  bring_up();
  search_setup();
  load_satellite_code(sat, 2, 0);
  release_input();
  wait_clocks(600);
  stage_search(cfg);
  wr(Submit, 1);
  next_search_record(words, started);
  if (words[0][11:4] != 0 || words[1][31:16] != 0)
    fail($sformatf("first search record after the reset has tag %0d and sequence %0d", words[0][11:4],
                   words[1][31:16]));
  wait_clocks(40000);
  rd_expect(AcqRecords, 1, 32'hFFFF);
  rd_expect(ring_reg(2, 'h10), ring_checked[2]);
  rd_expect(AcqStatus, 32'h0001_0000);
endtask

// BPSK(10) at 32.768 Msps, where one input sample is 0.31 chip. The data component carries a
// secondary chip every code period, which can cancel a block of the sweep, so the search
// takes two blocks.
task automatic test_search_bpsk10();
  svr_rf_sat sat;
  search_cfg_t cfg;
  int words[16];
  bit started;
  bring_up();
  search_setup();
  sat = add_satellite(0, SVR_RF_L5, 910, -2345.0, 50.0, 3077.6);
  load_satellite_code(sat, 4, 0);
  release_input();
  wait_clocks(600);
  cfg = l1_search(4, 0);
  cfg.modulation = 1;
  cfg.rate = 2;
  cfg.ncoh = 2;
  cfg.code_rate = 32'h5000_0000;
  cfg.aid = 32'(longint'(4294967296.0 / sat.carrier_ratio + 0.5));
  search_satellite(cfg, sat, words, started);
  if (!started) fail("the BPSK(10) search made no handoff");
  run_and_check(4 * 98208, 98208);
  final_ring(0);
  check_prompt_power(0);
endtask

// SEARCH TIME
// The E1 pilot over +-10 kHz in 250 Hz rows with a SinBOC replica, 4 ms coherent
task automatic test_search_time_e1();
  svr_rf_sat sat;
  search_cfg_t cfg;
  int words[16];
  bit started;
  bit chips[];
  bring_up();
  search_setup();
  sat = add_satellite(0, SVR_RF_E1, 600, 1830.0, 48.0, 2011.3);
  chips = sat.pilot_code;
  load_memory_code(7, 0, chips, 1'b1);
  release_input();
  wait_clocks(600);
  cfg = l1_search(7, 0);
  cfg.modulation = 2;
  cfg.period_ms = 4;
  cfg.coh_ms = 4;
  cfg.first = -40;
  cfg.last = 40;
  search_satellite(cfg, sat, words, started);
  if (!words[0][22]) fail("E1 search at 48 dB-Hz made no handoff");
  $display("search time E1 4 ms, 81 rows: %.3f ms from T_cap (target 33 ms), %.3f ms from the last captured sample",
           search_from_cap * 10.182e-6, search_from_last * 10.182e-6);

  // The time has a verdict line of its own, so that the test list can excuse a time miss alone
  if (search_from_cap <= 0)
    $display("TIME %s FAIL no search time measured", test_name);
  else if (search_from_cap > 33 * 98208)
    $display("TIME %s FAIL %.3f ms from T_cap, target 33 ms", test_name, search_from_cap * 10.182e-6);
  else
    $display("TIME %s PASS %.3f ms from T_cap, target 33 ms", test_name, search_from_cap * 10.182e-6);
endtask

`SVR_TEST(search_bin_offsets)
`SVR_TEST(search_refusals)
`SVR_TEST(search_ncoh2)
`SVR_TEST(search_time_e1)
`SVR_TEST(search_handoff_live)
`SVR_TEST(search_periods)
`SVR_TEST(reset_search)
`SVR_TEST(search_bpsk10)

// SECOND BAND
// Chips of a Gold pair by the rules of the code section, 1 meaning -1
function automatic void gold_chips(int length, logic [13:0] taps[2], logic [13:0] init[2], int cycle[2],
                                   output bit chips[]);
  logic [13:0] state[2] = init;
  chips = new[length];
  for (int j = 0; j < length; j++) begin
    bit chip = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (cycle[r] != 0 && j != 0 && j % cycle[r] == 0) state[r] = init[r];
      if (taps[r] != 0) begin
        int top = 0;
        for (int k = 0; k < 14; k++) if (taps[r][k]) top = k;
        chip ^= state[r][top];
      end
    end
    chips[j] = chip;
    for (int r = 0; r < 2; r++) state[r] = {state[r][12:0], ^(state[r] & taps[r])};
  end
endfunction

// L1 C/A and E1 on band 0, L5 on band 1 from code memory and from a Gold pair, each band
// with its own front-end settings, pulses on band 1 and slips on both
task automatic test_dual_band();
  svr_rf_sat sat[6];
  svr_rf_band band1;
  chan_cfg_t cfg;
  logic [13:0] taps[2] = '{14'h1B00, 14'h18ED};
  logic [13:0] init[2] = '{14'h1FFF, 14'h0ABC};
  int cycle[2] = '{8190, 0};
  bit chips[];
  bit data_chips[];
  logic [31:0] gold[8];
  logic [31:0] data;
  longint start;
  if (Bands < 2 || Channels < 6) begin
    fail("dual_band needs two bands and six channels");
    return;
  end
  bring_up();
  ring_setup(0, 32'h1000_0000, 16);
  svr_model_mask(0, 3, 32'hFFFF_0000);

  // Band 1 front end: its own DC shift, blanking, gain window and input level
  band1 = u_rf.band(1);
  band1.set_sigma_lsb(3.0);
  band1.pulse_on = 1'b1;
  band1.pulse_start = 30000;
  band1.pulse_period = 3001;
  band1.pulse_width = 120;
  band1.pulse_amplitude = 30.0;
  wr(20'h0_2100, 32'h0000_0A01);
  wr(20'h0_210C, 96);
  wr(20'h0_2108, 32'h0010_0001);
  wr(20'h0_2144, 2048);
  wr(20'h0_2148, 256);
  wr(20'h0_214C, 384);

  // Satellites and codes
  sat[0] = add_satellite(0, SVR_RF_L1CA, 700, 1450.0, 48.0, 120.5);
  sat[1] = add_satellite(0, SVR_RF_E1, 701, -2330.0, 49.0, 1500.25);
  sat[2] = add_satellite(0, SVR_RF_L1CA, 702, -3875.0, 47.0, 840.0);
  sat[3] = add_satellite(1, SVR_RF_L5, 703, 2210.0, 49.0, 4000.5);
  sat[4] = add_satellite(1, SVR_RF_L5, 704, -1180.0, 49.0, 9000.0);
  sat[5] = add_satellite(1, SVR_RF_L5, 705, 640.0, 48.0, 77.75);
  gold_chips(10230, taps, init, cycle, chips);
  sat[4].set_code(SVR_RF_DATA, chips);
  load_satellite_code(sat[0], 0, 0);
  chips = sat[1].pilot_code;
  data_chips = sat[1].data_code;
  load_memory_code(1, 100, chips, 1'b0, data_chips);
  load_satellite_code(sat[2], 2, 400);
  load_satellite_code(sat[3], 3, 500);
  gold = '{32'(taps[0]), 32'(init[0]) | (32'(cycle[0]) << 16), 32'(taps[1]), 32'(init[1]) | (32'(cycle[1]) << 16),
           0, 0, 0, 0};
  write_slot(4, 10230, 1'b1, 0, 0, 32'h0001_0000, 32'h0, gold);
  load_satellite_code(sat[5], 5, 900);
  release_input();
  wait_clocks(600);

  // Channels on the truth
  start = period_now() + 800;
  for (int c = 0; c < 6; c++) begin
    int band = c < 3 ? 0 : 1;
    if (c == 1) begin
      int chip;
      logic [31:0] frac;
      cfg = bpsk1_config(sat[1], 1, 0);
      cfg.modulation = 3;
      cfg.very = 2048;
      stage_channel(1, cfg);
      truth_start(sat[1], 0, start, chip, frac);
      start_channel(1, start, chip, frac);
      truth_sat[1] = sat[1];
      truth_band[1] = 0;
    end else begin
      start_on_satellite(c, sat[c], c, start, 0.0, band);
    end
  end
  run_and_check(5 * 98208, 98208);

  // Slips on both bands. A slip moves the bus against the RF by one sample, which is a
  // tenth of a chip at BPSK(10), so band 1 leaves the truth check from here.
  for (int c = 3; c < 6; c++) truth_sat[c] = null;
  for (int b = 0; b < 2; b++) begin
    u_rf.inject_slip(b, SVR_RF_SLIP_MISSING);
    wait_clocks(5003);
    u_rf.inject_slip(b, SVR_RF_SLIP_EXTRA);
    wait_clocks(4001);
  end
  run_and_check(4 * 98208, 98208);

  // Noise alone crosses the band 1 threshold, so blanking is switched off before the counters
  // are read. The model's count is then that of the read whatever its lag.
  band1.pulse_on = 1'b0;
  wr(20'h0_2108, 0);
  wait_clocks(3000);
  wait_model();
  for (int b = 0; b < 2; b++) begin
    rd(20'h0_2014 + 20'(b * 'h100), data);
    if (data !== 32'(svr_model_counter(b, 1)))
      fail($sformatf("band %0d SLIP_COUNT %08h, expected %08h", b, data, svr_model_counter(b, 1)));
    rd(20'h0_2010 + 20'(b * 'h100), data);
    if (data !== 32'(svr_model_counter(b, 0)))
      fail($sformatf("band %0d BLANK_COUNT %0d, expected %0d", b, data, svr_model_counter(b, 0)));
  end
  if (svr_model_counter(1, 0) == 0) fail("the band 1 pulses blanked no sample");
  final_ring(0);
  for (int c = 0; c < 6; c++) check_prompt_power(c);
  $display("gain codes: band 0 %0d, band 1 %0d", agc_gain[0], agc_gain[Bands-1]);
endtask
`SVR_TEST(dual_band)
