module svr_rf_check;
  import svr_rf_pkg::*;

  localparam int     Bands       = 2;
  localparam longint MainSamples = 6_547_200;   // 200 ms, enough for 35 dB-Hz within 1 dB
  localparam longint StatSamples = 100_000;
  localparam real    Spacing     = 0.25;        // early and late, chips
  localparam real    WeakCn0     = 35.0;
  localparam real    StrongCn0   = 50.0;
  localparam real    ClockPeriod = 10.1824;     // ns, 98.208 MHz

  typedef enum int {
    IDLE,
    MAIN,
    AGC,
    INTERFERERS
  } phase_e;

  logic                  clk;
  logic                  rst_n = 1'b0;
  logic [Bands-1:0]      smp_valid;
  logic [Bands-1:0][3:0] smp_i;
  logic [Bands-1:0][3:0] smp_q;
  logic [Bands-1:0][5:0] agc_gain = {6'd32, 6'd32};

  int         failures;
  phase_e     phase = IDLE;
  svr_rf_band rf_band[Bands];

  svr_rf_model #(
    .Bands (Bands),
    .Seed  (11)
  ) u_rf (
    .clk         (clk),
    .rst_n       (rst_n),
    .smp_valid_o (smp_valid),
    .smp_i_o     (smp_i),
    .smp_q_o     (smp_q),
    .agc_gain_i  (agc_gain)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  function automatic void check(string name, bit ok, string detail);
    if (!ok) failures += 1;
    $display("%s  %-34s %s", ok ? "PASS" : "FAIL", name, detail);
  endfunction

  // LOCAL REPLICA
  function automatic real subcarrier(svr_rf_mod_e modulation, svr_rf_comp_e component, real fraction);
    real boc11 = fraction < 0.5 ? 1.0 : -1.0;
    real boc61 = $rtoi($floor(fraction * 12.0)) % 2 == 0 ? 1.0 : -1.0;
    if (modulation == SVR_RF_BOC11) return boc11;
    if (modulation == SVR_RF_CBOC) begin
      return component == SVR_RF_DATA ? $sqrt(10.0 / 11.0) * boc11 + $sqrt(1.0 / 11.0) * boc61
                                      : $sqrt(10.0 / 11.0) * boc11 - $sqrt(1.0 / 11.0) * boc61;
    end
    return 1.0;
  endfunction

  // Complex envelope at the truth code phase plus an offset, before the carrier
  function automatic void replica(svr_rf_sat sat, longint n, real offset, output real rep_i, output real rep_q);
    longint epoch;
    real    position;
    int     index;
    real    value_data;
    real    value_pilot;

    sat.code_truth(n, epoch, position);
    position += offset;
    if (position < 0.0) begin
      position += sat.code_length;
      epoch -= 1;
    end else if (position >= sat.code_length) begin
      position -= sat.code_length;
      epoch += 1;
    end
    index = $rtoi(position);

    value_data = sat.chip(SVR_RF_DATA, index) * subcarrier(sat.modulation, SVR_RF_DATA, position - index)
                 * sat.component_sign_at(epoch, SVR_RF_DATA);
    if (sat.signal == SVR_RF_L1CA) begin
      rep_i = value_data;
      rep_q = 0.0;
      return;
    end
    value_pilot = sat.chip(SVR_RF_PILOT, index) * subcarrier(sat.modulation, SVR_RF_PILOT, position - index)
                  * sat.component_sign_at(epoch, SVR_RF_PILOT);
    if (sat.signal == SVR_RF_E1) begin
      rep_i = (value_data - value_pilot) / $sqrt(2.0);
      rep_q = 0.0;
    end else begin
      rep_i = value_data / $sqrt(2.0);
      rep_q = value_pilot / $sqrt(2.0);
    end
  endfunction

  // Class members are read through handles, which the used check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class svr_rf_probe;
    string     name;
    int        band_index;
    svr_rf_sat sat;
    bit        discriminate;
    real       prompt_re;
    real       prompt_im;
    real       early;
    real       late;
    real       norm;

    function new(string probe_name, int probe_band, svr_rf_sat probe_sat, bit with_early_late);
      name         = probe_name;
      band_index   = probe_band;
      sat          = probe_sat;
      discriminate = with_early_late;
    endfunction

    function void add(longint n, int sample_i, int sample_q);
      real angle  = 2.0 * Pi * sat.carrier_phase(n);
      real cosine = $cos(angle);
      real sine   = $sin(angle);
      real rep_i;
      real rep_q;
      real re;
      real im;

      replica(sat, n, 0.0, rep_i, rep_q);
      re = rep_i * cosine - rep_q * sine;
      im = rep_i * sine + rep_q * cosine;
      prompt_re += sample_i * re + sample_q * im;
      prompt_im += sample_q * re - sample_i * im;
      norm      += re * re + im * im;
      if (!discriminate) return;

      replica(sat, n, -Spacing, rep_i, rep_q);
      early += sample_i * (rep_i * cosine - rep_q * sine) + sample_q * (rep_i * sine + rep_q * cosine);
      replica(sat, n, Spacing, rep_i, rep_q);
      late  += sample_i * (rep_i * cosine - rep_q * sine) + sample_q * (rep_i * sine + rep_q * cosine);
    endfunction

    function real cn0_dbhz(real noise_variance);
      real amplitude = prompt_re / norm;
      return 10.0 * $log10(amplitude * amplitude * SampleRate / (2.0 * noise_variance));
    endfunction

    // Triangle peak offset from early minus late at +-Spacing
    function real code_error();
      return (late - early) / (2.0 * prompt_re);
    endfunction

    function real carrier_error();
      return $atan2(prompt_im, prompt_re) / (2.0 * Pi);
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // SCENE
  svr_rf_probe probes[$];
  svr_rf_rng   scene = new(2024);

  function automatic svr_rf_sat make_sat(svr_rf_signal_e signal, longint unsigned seed, real cn0,
                                         real doppler, real rate, real jerk, real code_phase,
                                         real carrier_phase);
    svr_rf_sat sat = new(signal, seed);
    sat.cn0_dbhz       = cn0;
    sat.doppler_hz     = doppler;
    sat.doppler_rate   = rate;
    sat.doppler_jerk   = jerk;
    sat.code_phase0    = code_phase;
    sat.carrier_phase0 = carrier_phase;
    return sat;
  endfunction

  function automatic void fill_band(int index, int first_slot);
    for (int slot = first_slot; slot < MaxSats; slot++) begin
      svr_rf_signal_e signal = index == 0 ? (slot % 2 == 0 ? SVR_RF_L1CA : SVR_RF_E1)
                                          : (slot % 2 == 0 ? SVR_RF_L5 : SVR_RF_E5A);
      svr_rf_sat sat = make_sat(signal, 64'(100 + 16 * index + slot), 40.0 + 5.0 * scene.uniform(),
                                8000.0 * scene.uniform() - 4000.0, 2.0 * scene.uniform() - 1.0,
                                0.02 * scene.uniform() - 0.01, 0.0, scene.uniform());
      sat.code_phase0 = sat.code_length * scene.uniform();
      rf_band[index].attach(slot, sat);
    end
  endfunction

  function automatic void add_probe(int index, int slot, string name, svr_rf_sat sat, bit discriminate);
    svr_rf_probe probe = new(name, index, sat, discriminate);
    rf_band[index].attach(slot, sat);
    probes.push_back(probe);
  endfunction

  function automatic void build_scene();
    svr_rf_sat sat;

    rf_band[0].strobe_phase = 0;
    rf_band[1].strobe_phase = 2;
    rf_band[1].set_if(250.0e3);

    sat = make_sat(SVR_RF_L1CA, 1, StrongCn0, 2345.6, -0.7, 0.02, 100.37, 0.3);
    sat.epoch0 = 3;
    add_probe(0, 0, "L1 C/A strong", sat, 1'b1);
    sat = make_sat(SVR_RF_E1, 2, WeakCn0, -1789.3, 0.4, -0.01, 3000.8, 0.7);
    add_probe(0, 1, "E1 CBOC weak", sat, 1'b0);
    sat = make_sat(SVR_RF_L5, 3, StrongCn0, 1456.7, 0.9, 0.03, 5000.2, 0.1);
    add_probe(1, 0, "L5 strong", sat, 1'b1);
    sat = make_sat(SVR_RF_E5A, 4, WeakCn0, -2876.5, -0.3, 0.0, 777.7, 0.9);
    add_probe(1, 1, "E5a weak", sat, 1'b0);
    fill_band(0, 2);
    fill_band(1, 2);
  endfunction

  // SAMPLE MONITOR
  longint      tb_cycle;
  longint      last_index[Bands];
  logic  [7:0] last_value[Bands];
  longint      expect_missing[Bands][$];
  longint      expect_extra[Bands][$];
  longint      seen_missing[Bands][$];
  longint      seen_extra[Bands][$];
  int          pattern_errors;
  real         power[Bands];
  longint      count[Bands];
  real         tone_re;
  real         tone_im;
  longint      pulse_samples;
  longint      pulse_unsaturated;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_cycle   <= 0;
      last_index <= '{default: -1};
    end else begin
      tb_cycle <= tb_cycle + 1;
      for (int b = 0; b < Bands; b++) begin
        if (smp_valid[b]) observe(b, u_rf.smp_index[b], int'($signed(smp_i[b])), int'($signed(smp_q[b])));
      end
    end
  end

  function automatic void observe(int b, longint n, int sample_i, int sample_q);
    longint offset = tb_cycle - 1 - longint'(rf_band[b].strobe_phase);

    // Strobe pattern
    if (offset % 3 == 1 && n == last_index[b]) begin
      seen_extra[b].push_back(n);
      if (last_value[b] != {smp_i[b], smp_q[b]}) pattern_errors += 1;
      return;
    end
    if (offset % 3 != 0 || n != offset / 3) pattern_errors += 1;
    if (n == last_index[b] + 2) seen_missing[b].push_back(n - 1);
    else if (n != last_index[b] + 1) pattern_errors += 1;
    last_index[b] = n;
    last_value[b] = {smp_i[b], smp_q[b]};

    // Slip schedule
    foreach (expect_missing[b][k]) if (expect_missing[b][k] == n + 1) u_rf.inject_slip(b, SVR_RF_SLIP_MISSING);
    foreach (expect_extra[b][k]) if (expect_extra[b][k] == n + 1) u_rf.inject_slip(b, SVR_RF_SLIP_EXTRA);

    // Statistics
    case (phase)
      MAIN: begin
        power[b] += sample_i * sample_i + sample_q * sample_q;
        count[b] += 1;
        foreach (probes[k]) if (probes[k].band_index == b) probes[k].add(n, sample_i, sample_q);
      end
      AGC: begin
        power[b] += sample_i * sample_i + sample_q * sample_q;
        count[b] += 1;
      end
      INTERFERERS: begin
        if (b == 0) begin
          real angle = 2.0 * Pi * wrap_cycles(rf_band[0].cw_hz * real'(n) / SampleRate);
          tone_re  += sample_i * $cos(angle) + sample_q * $sin(angle);
          tone_im  += sample_q * $cos(angle) - sample_i * $sin(angle);
          power[b] += sample_i * sample_i + sample_q * sample_q;
          count[b] += 1;
        end else if (rf_band[1].in_pulse(n)) begin
          pulse_samples += 1;
          if (!(sample_i inside {-8, 7} || sample_q inside {-8, 7})) pulse_unsaturated += 1;
        end
      end
      default: ;
    endcase
  endfunction

  // One long delay rather than a wait per clock, which would cost the scheduler
  // a large share of the run. The delay is never zero.
  task automatic run_samples(longint samples);
    /* verilator lint_off ZERODLY */
    #(3.0 * ClockPeriod * samples);
    /* verilator lint_on ZERODLY */
    @(negedge clk);
  endtask

  function automatic void clear_statistics();
    power   = '{default: 0.0};
    count   = '{default: 0};
    tone_re = 0.0;
    tone_im = 0.0;
  endfunction

  // QUANTIZER LAW
  // Abramowitz and Stegun 7.1.26, error below 1.5e-7
  function automatic real erf(real x);
    real t = 1.0 / (1.0 + 0.3275911 * (x < 0.0 ? -x : x));
    real y = 1.0 - t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027
             + t * 1.061405429)))) * $exp(-x * x);
    return x < 0.0 ? -y : y;
  endfunction

  function automatic real normal_cdf(real x);
    return 0.5 * (1.0 + erf(x / $sqrt(2.0)));
  endfunction

  // Mean square of the 4-bit output for Gaussian input of rms sigma_lsb
  function automatic real quantized_power(real sigma_lsb);
    real total = 0.0;
    for (int level = -8; level <= 7; level++) begin
      real upper = level == 7 ? 1.0 : normal_cdf((level + 0.5) / sigma_lsb);
      real lower = level == -8 ? 0.0 : normal_cdf((level - 0.5) / sigma_lsb);
      total += level * level * (upper - lower);
    end
    return total;
  endfunction

  // CHECKS
  function automatic string list_text(longint values[$]);
    string text = "";
    foreach (values[k]) text = {text, k == 0 ? "" : " ", $sformatf("%0d", values[k])};
    return values.size() == 0 ? "none" : text;
  endfunction

  function automatic void check_main();
    real variance[Bands];
    real code_drift    = 0.0;
    real carrier_drift = 0.0;

    for (int b = 0; b < Bands; b++) variance[b] = power[b] / (2.0 * count[b]);
    foreach (probes[k]) begin
      real measured = probes[k].cn0_dbhz(variance[probes[k].band_index]);
      real target   = probes[k].sat.cn0_dbhz;
      check({probes[k].name, " C/N0"}, measured > target - 1.0 && measured < target + 1.0,
            $sformatf("%.2f dB-Hz measured, %.1f set", measured, target));
      if (probes[k].discriminate) begin
        real code    = probes[k].code_error();
        real carrier = probes[k].carrier_error();
        check({probes[k].name, " code peak"}, code > -1.0 / 32.0 && code < 1.0 / 32.0,
              $sformatf("%.5f chip from truth", code));
        check({probes[k].name, " carrier phase"}, carrier > -0.01 && carrier < 0.01,
              $sformatf("%.5f cycle from truth", carrier));
      end
    end

    for (int b = 0; b < Bands; b++) begin
      for (int slot = 0; slot < MaxSats; slot++) begin
        svr_rf_sat sat = rf_band[b].sats[slot];
        if (sat != null && sat.max_code_drift > code_drift) code_drift = sat.max_code_drift;
        if (sat != null && sat.max_carrier_drift > carrier_drift) carrier_drift = sat.max_carrier_drift;
      end
    end
    check("recurrence drift", code_drift < 1.0e-6 && carrier_drift < 1.0e-6,
          $sformatf("%.2e chip, %.2e cycle", code_drift, carrier_drift));

    for (int b = 0; b < Bands; b++) begin
      check($sformatf("band %0d slips", b),
            seen_missing[b] == expect_missing[b] && seen_extra[b] == expect_extra[b]
            && rf_band[b].missing_count == expect_missing[b].size()
            && rf_band[b].extra_count == expect_extra[b].size(),
            $sformatf("missing at %s, extra at %s, model counts %0d and %0d", list_text(seen_missing[b]),
                      list_text(seen_extra[b]), rf_band[b].missing_count, rf_band[b].extra_count));
    end
    check("strobe phase and sample index", pattern_errors == 0,
          $sformatf("%0d pattern errors", pattern_errors));
  endfunction

  task automatic check_agc();
    int codes[3] = '{20, 32, 44};
    for (int b = 0; b < Bands; b++) begin
      for (int slot = 0; slot < MaxSats; slot++) rf_band[b].sats[slot].enabled = 1'b0;
    end
    foreach (codes[c]) begin
      @(negedge clk);
      agc_gain = {6'(codes[c]), 6'(codes[c])};
      phase    = IDLE;
      run_samples(4);
      clear_statistics();
      phase = AGC;
      run_samples(StatSamples);
      phase = IDLE;
      for (int b = 0; b < Bands; b++) begin
        real sigma    = rf_band[b].noise_sigma * 10.0 ** ((codes[c] - 32) / 20.0)
                        * 8.0 / rf_band[b].full_scale;
        real expected = quantized_power(sigma);
        real measured = power[b] / (2.0 * count[b]);
        check($sformatf("band %0d AGC law at code %0d", b, codes[c]),
              measured > 0.98 * expected && measured < 1.02 * expected,
              $sformatf("mean square %.4f LSB^2, %.4f expected", measured, expected));
      end
    end
  endtask

  task automatic check_interferers();
    real amplitude;
    real variance;
    real ratio;

    @(negedge clk);
    agc_gain = {6'd32, 6'd32};
    rf_band[0].cw_hz    = 1.25e6;
    rf_band[0].cw_jn_db = -6.0;
    rf_band[0].cw_on    = 1'b1;
    rf_band[1].pulse_on = 1'b1;
    run_samples(4);
    clear_statistics();
    phase = INTERFERERS;
    run_samples(StatSamples);
    phase = IDLE;

    amplitude = $sqrt(tone_re * tone_re + tone_im * tone_im) / count[0];
    variance  = (power[0] / count[0] - amplitude * amplitude) / 2.0;
    ratio     = 10.0 * $log10(amplitude * amplitude / (2.0 * variance));
    check("band 0 CW tone J/N", ratio > -7.0 && ratio < -5.0,
          $sformatf("%.2f dB measured, -6.0 set", ratio));
    check("band 1 pulse saturates the ADC", pulse_samples > 0 && pulse_unsaturated == 0,
          $sformatf("%0d of %0d pulse samples below full scale", pulse_unsaturated, pulse_samples));
  endtask

  function automatic void check_seeds();
    svr_rf_band first  = new(5);
    svr_rf_band second = new(5);
    svr_rf_band other  = new(6);
    int         mismatches = 0;
    int         differences = 0;
    svr_rf_band set[3] = '{first, second, other};

    foreach (set[k]) begin
      set[k].attach(0, make_sat(SVR_RF_E1, 9, 45.0, 1000.0, 0.5, 0.0, 12.5, 0.0));
      set[k].attach(1, make_sat(SVR_RF_L1CA, 10, 45.0, -700.0, 0.0, 0.0, 3.0, 0.5));
    end
    for (longint n = 0; n < 20_000; n++) begin
      foreach (set[k]) set[k].synthesize(n);
      if (first.analog_i != second.analog_i || first.analog_q != second.analog_q) mismatches += 1;
      if (first.analog_i != other.analog_i) differences += 1;
    end
    check("same seed, same samples", mismatches == 0 && differences > 19_000,
          $sformatf("%0d mismatches, %0d differences to another seed", mismatches, differences));
  endfunction

  // The mean over eight codes keeps the code's own sidelobes, about 1/sqrt(4092)
  // at one chip, from moving the side peak level.
  function automatic void check_boc();
    int  length = 32 * 4092;
    real wave[] = new[length];
    real correlation[-40:40];
    int  side[2];

    correlation = '{default: 0.0};
    for (int code = 0; code < 8; code++) begin
      svr_rf_sat sat = new(SVR_RF_E1, 64'(70 + code));
      sat.modulation = SVR_RF_BOC11;
      sat.commit();
      foreach (wave[m]) wave[m] = sat.waveform(SVR_RF_PILOT, m / 32.0);
      for (int shift = -40; shift <= 40; shift++) begin
        real sum = 0.0;
        foreach (wave[m]) sum += wave[m] * wave[(m + shift + length) % length];
        correlation[shift] += sum / length / 8.0;
      end
    end

    // Deepest point on each side, between a quarter and three quarters of a chip
    side = '{-8, 8};
    for (int shift = 8; shift <= 24; shift++) begin
      if (correlation[-shift] < correlation[side[0]]) side[0] = -shift;
      if (correlation[shift] < correlation[side[1]]) side[1] = shift;
    end
    foreach (side[k]) begin
      int  distance = side[k] < 0 ? -side[k] : side[k];
      real level    = 20.0 * $log10(-correlation[side[k]] / correlation[0]);
      check($sformatf("SinBOC(1,1) side peak %s", k == 0 ? "early" : "late"),
            distance >= 15 && distance <= 17 && level > -6.5 && level < -5.5,
            $sformatf("at %.4f chip, %.2f dB", side[k] / 32.0, level));
    end
  endfunction

  // SEQUENCE
  initial begin
    longint speed_samples;

    for (int b = 0; b < Bands; b++) rf_band[b] = u_rf.band(b);
    // Throughput runs, timed from outside, with and without the clock
    if ($value$plusargs("speed_direct=%d", speed_samples)) begin
      fill_band(0, 0);
      fill_band(1, 0);
      for (longint n = 0; n < speed_samples; n++) begin
        for (int b = 0; b < Bands; b++) rf_band[b].synthesize(n);
      end
      $display("synthesized %0d samples on %0d bands of %0d satellites", speed_samples, Bands, MaxSats);
      $finish;
    end
    if ($value$plusargs("speed_samples=%d", speed_samples)) begin
      fill_band(0, 0);
      fill_band(1, 0);
      repeat (4) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;
      run_samples(speed_samples);
      $display("ran %0d samples on %0d bands of %0d satellites", speed_samples, Bands, MaxSats);
      $finish;
    end

    build_scene();
    expect_missing[0].push_back(10_000);
    expect_extra[0].push_back(20_000);
    expect_extra[1].push_back(15_000);
    expect_missing[1].push_back(25_000);
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    clear_statistics();
    phase = MAIN;
    run_samples(MainSamples);
    phase = IDLE;
    check_main();
    check_agc();
    check_interferers();
    check_seeds();
    check_boc();

    if (failures != 0) $fatal(1, "svr_rf_check: %0d checks failed", failures);
    $display("svr_rf_check: all checks passed");
    $finish;
  end

endmodule
