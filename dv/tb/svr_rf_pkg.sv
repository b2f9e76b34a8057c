package svr_rf_pkg;

  // CONSTANTS
  localparam real SampleRate    = 32.736e6;
  localparam real ChipRate      = 1.023e6;        // BPSK(1) and E1, times ten for L5 and E5a
  localparam real Pi            = 3.14159265358979323846;
  localparam real Sqrt2         = 1.41421356237309505;
  localparam real CbocAlpha     = 0.953462589245592;  // sqrt(10/11)
  localparam real CbocBeta      = 0.301511344577764;  // sqrt(1/11)
  localparam int  MaxSats       = 12;
  localparam int  TableSize     = 4096;
  localparam int  SubchipParts  = 12;             // twelfths of a chip resolve BOC(6,1)
  localparam int  MaxCode       = 10230;

  // The sample recurrences are rebuilt from the closed form every 4,096 samples
  // (125 us), which holds their rounding drift near 1e-8 chip.
  localparam int  AnchorSamples = 4096;

  typedef enum int {
    SVR_RF_L1CA,
    SVR_RF_E1,
    SVR_RF_L5,
    SVR_RF_E5A
  } svr_rf_signal_e;

  typedef enum int {
    SVR_RF_BPSK,
    SVR_RF_BOC11,
    SVR_RF_CBOC
  } svr_rf_mod_e;

  typedef enum int {
    SVR_RF_DATA,
    SVR_RF_PILOT
  } svr_rf_comp_e;

  typedef enum int {
    SVR_RF_SLIP_MISSING,
    SVR_RF_SLIP_EXTRA
  } svr_rf_slip_e;

  // CARRIER TABLE
  real cos_table[TableSize + 2];
  real sin_table[TableSize + 2];
  bit  tables_ready;

  function automatic void build_tables();
    if (tables_ready) return;
    for (int k = 0; k < TableSize + 2; k++) begin
      cos_table[k] = $cos(2.0 * Pi * k / TableSize);
      sin_table[k] = $sin(2.0 * Pi * k / TableSize);
    end
    tables_ready = 1'b1;
  endfunction

  // Phase in cycles, within [0, 1)
  function automatic void rotor(real phase, output real cosine, output real sine);
    real position = phase * TableSize;
    int  index    = $rtoi(position);
    real weight   = position - index;
    cosine = cos_table[index] + weight * (cos_table[index + 1] - cos_table[index]);
    sine   = sin_table[index] + weight * (sin_table[index + 1] - sin_table[index]);
  endfunction

  function automatic real wrap_cycles(real phase);
    return phase - $floor(phase);
  endfunction

  // RANDOM SOURCES
  function automatic longint unsigned mix64(longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  // Each source owns a splitmix64 stream, so switching one satellite or band off
  // leaves every other stream unchanged.
  // The classes live beside their types in this one package. Verilator does not
  // follow class members through handles, so its used and driven checks are off.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class svr_rf_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      reseed(seed);
    endfunction

    function void reseed(longint unsigned seed);
      state = mix64(seed ^ 64'h5356_5245_5346_4E53);
    endfunction

    function longint unsigned next();
      state += 64'h9E37_79B9_7F4A_7C15;
      return mix64(state);
    endfunction

    function bit coin();
      return 1'(next() >> 63);
    endfunction

    function real uniform();
      longint unsigned value = next() >> 11;
      return real'(value) * 1.1102230246251565e-16;
    endfunction

    // Marsaglia polar method
    function void gaussian_pair(output real first, output real second);
      real u;
      real v;
      real radius;
      do begin
        u      = 2.0 * uniform() - 1.0;
        v      = 2.0 * uniform() - 1.0;
        radius = u * u + v * v;
      end while (radius >= 1.0 || radius == 0.0);
      radius = $sqrt(-2.0 * $ln(radius) / radius);
      first  = u * radius;
      second = v * radius;
    endfunction
  endclass

  // SATELLITE
  // Amplitude convention: a satellite of total power A^2 (complex envelope) sits in
  // complex white noise of variance sigma^2 per rail at fs, so N0 = 2 sigma^2 / fs
  // and A = sqrt(2 sigma^2 10^(C/N0 / 10) / fs). Data and pilot share A^2 equally.
  class svr_rf_sat;
    svr_rf_signal_e  signal;
    svr_rf_mod_e     modulation;
    bit              enabled = 1'b1;
    real             cn0_dbhz = 45.0;
    real             doppler_hz;
    real             doppler_rate;          // Hz/s
    real             doppler_jerk;          // Hz/s^2
    real             code_phase0;           // chips into the primary code at sample 0
    longint          epoch0;                // primary epochs elapsed before sample 0
    real             carrier_phase0;        // cycles at sample 0
    bit              data_on = 1'b1;
    int              symbol_epochs;         // primary epochs per data symbol

    int              code_length;
    int              chip_ticks;            // chips per sample in 32nds
    real             carrier_ratio;         // carrier frequency over chip rate
    bit              data_code[];
    bit              pilot_code[];
    bit              data_secondary[];
    bit              pilot_secondary[];
    longint unsigned data_seed;

    real             if_hz;                 // copied from the band on attach
    real             noise_sigma = 1.0;

    real             max_code_drift;        // chips, recurrence against closed form
    real             max_carrier_drift;     // cycles

    local bit        has_pilot;
    local bit        pilot_quadrature;
    local real       data_amplitude;
    local real       pilot_amplitude;
    local real       data_subcarrier[SubchipParts];
    local real       pilot_subcarrier[SubchipParts];
    local real       data_gain;
    local real       pilot_gain;
    local bit [MaxCode-1:0] data_bits;    // packed copies, faster than dynamic arrays
    local bit [MaxCode-1:0] pilot_bits;

    local longint    next_index = -1;
    local int        anchor_count;
    local longint    epoch;
    local real       code_position;
    local real       code_step;
    local real       code_step2;
    local real       code_step3;
    local real       carrier_position;
    local real       carrier_step;
    local real       carrier_step2;
    local real       carrier_step3;

    function new(svr_rf_signal_e signal_type, longint unsigned seed);
      svr_rf_rng rng = new(seed);
      int data_secondary_length;
      int pilot_secondary_length;

      build_tables();
      signal = signal_type;
      // Signal defaults, symbol rates 50, 250, 100 and 50 per second
      case (signal)
        SVR_RF_L1CA: begin
          code_length            = 1023;
          chip_ticks             = 1;
          carrier_ratio          = 1540.0;
          modulation             = SVR_RF_BPSK;
          symbol_epochs          = 20;
          data_secondary_length  = 0;
          pilot_secondary_length = 0;
        end
        SVR_RF_E1: begin
          code_length            = 4092;
          chip_ticks             = 1;
          carrier_ratio          = 1540.0;
          modulation             = SVR_RF_CBOC;
          symbol_epochs          = 1;
          data_secondary_length  = 0;
          pilot_secondary_length = 25;
        end
        SVR_RF_L5: begin
          code_length            = 10230;
          chip_ticks             = 10;
          carrier_ratio          = 115.0;
          modulation             = SVR_RF_BPSK;
          symbol_epochs          = 10;
          data_secondary_length  = 10;
          pilot_secondary_length = 20;
        end
        default: begin
          code_length            = 10230;
          chip_ticks             = 10;
          carrier_ratio          = 115.0;
          modulation             = SVR_RF_BPSK;
          symbol_epochs          = 20;
          data_secondary_length  = 20;
          pilot_secondary_length = 100;
        end
      endcase

      // Code draws
      data_code = new[code_length];
      foreach (data_code[k]) data_code[k] = rng.coin();
      if (signal != SVR_RF_L1CA) begin
        pilot_code = new[code_length];
        foreach (pilot_code[k]) pilot_code[k] = rng.coin();
      end
      data_secondary = new[data_secondary_length];
      foreach (data_secondary[k]) data_secondary[k] = rng.coin();
      pilot_secondary = new[pilot_secondary_length];
      foreach (pilot_secondary[k]) pilot_secondary[k] = rng.coin();
      data_seed = rng.next();
      commit();
    endfunction

    // Chips are stored as bits, 0 for +1 and 1 for -1
    function void set_code(svr_rf_comp_e component, bit chips[]);
      if (chips.size() != code_length) $fatal(1, "code of %0d chips, %0d expected", chips.size(), code_length);
      if (component == SVR_RF_DATA) data_code = chips;
      else pilot_code = chips;
      commit();
    endfunction

    function void set_secondary(svr_rf_comp_e component, bit chips[]);
      if (component == SVR_RF_DATA) data_secondary = chips;
      else pilot_secondary = chips;
      next_index = -1;
    endfunction

    function int chip(svr_rf_comp_e component, int index);
      bit value = component == SVR_RF_DATA ? data_code[index] : pilot_code[index];
      return value ? -1 : 1;
    endfunction

    // Derived values, called again after any field is changed
    function void commit();
      real amplitude = $sqrt(2.0 * noise_sigma * noise_sigma * 10.0 ** (cn0_dbhz / 10.0) / SampleRate);

      if (chip_ticks != 1 && modulation != SVR_RF_BPSK) begin
        $fatal(1, "BOC and CBOC need a 1.023 Mchip/s code");
      end
      foreach (data_code[k]) data_bits[k] = data_code[k];
      foreach (pilot_code[k]) pilot_bits[k] = pilot_code[k];

      // E1-C is subtracted from E1-B on the in-phase rail, as the Galileo signal
      // definition has it. The L5 and E5a pilots sit on the quadrature rail.
      has_pilot        = signal != SVR_RF_L1CA;
      pilot_quadrature = signal == SVR_RF_L5 || signal == SVR_RF_E5A;
      data_amplitude   = has_pilot ? amplitude / Sqrt2 : amplitude;
      pilot_amplitude  = signal == SVR_RF_E1 ? -amplitude / Sqrt2 : amplitude / Sqrt2;

      for (int part = 0; part < SubchipParts; part++) begin
        real boc11 = part < SubchipParts / 2 ? 1.0 : -1.0;
        real boc61 = part % 2 == 0 ? 1.0 : -1.0;
        case (modulation)
          SVR_RF_BOC11: begin
            data_subcarrier[part]  = boc11;
            pilot_subcarrier[part] = boc11;
          end
          SVR_RF_CBOC: begin
            data_subcarrier[part]  = CbocAlpha * boc11 + CbocBeta * boc61;
            pilot_subcarrier[part] = CbocAlpha * boc11 - CbocBeta * boc61;
          end
          default: begin
            data_subcarrier[part]  = 1.0;
            pilot_subcarrier[part] = 1.0;
          end
        endcase
      end
      next_index = -1;
    endfunction

    // TRUTH
    function real doppler(longint n);
      real t = real'(n) / SampleRate;
      return doppler_hz + doppler_rate * t + doppler_jerk * t * t / 2.0;
    endfunction

    function real carrier_freq(longint n);
      return if_hz + doppler(n);
    endfunction

    function real carrier_phase(longint n);
      real t = real'(n) / SampleRate;
      return carrier_phase0 + (if_hz + doppler_hz) * t + doppler_rate * t * t / 2.0
             + doppler_jerk * t * t * t / 6.0;
    endfunction

    function real code_rate(longint n);
      return chip_ticks * ChipRate + doppler(n) / carrier_ratio;
    endfunction

    // The nominal chip count is an exact multiple of 1/32 chip, so it is kept in
    // integers and only the Doppler part goes through floating point.
    function void code_truth(longint n, output longint epoch_count, output real phase);
      real    t        = real'(n) / SampleRate;
      longint ticks    = n * chip_ticks;
      real    fraction = code_phase0 + real'(ticks & 31) / 32.0
                         + (doppler_hz * t + doppler_rate * t * t / 2.0 + doppler_jerk * t * t * t / 6.0)
                           / carrier_ratio;
      real    whole    = $floor(fraction);
      longint total    = epoch0 * code_length + (ticks >>> 5) + longint'(whole);
      epoch_count = total / longint'(code_length);
      if (total % longint'(code_length) < 0) epoch_count -= 1;
      phase = real'(total - epoch_count * code_length) + (fraction - whole);
      if (phase >= code_length) begin
        phase -= code_length;
        epoch_count += 1;
      end
    endfunction

    function real code_phase(longint n);
      longint epoch_count;
      real    phase;
      code_truth(n, epoch_count, phase);
      return phase;
    endfunction

    function longint code_epoch(longint n);
      longint epoch_count;
      real    phase;
      code_truth(n, epoch_count, phase);
      return epoch_count;
    endfunction

    function int data_sign_at(longint epoch_count);
      if (!data_on || symbol_epochs == 0) return 1;
      return mix64(data_seed ^ (epoch_count / longint'(symbol_epochs))) >> 63 == 0 ? 1 : -1;
    endfunction

    function int secondary_sign_at(longint epoch_count, svr_rf_comp_e component);
      int length = component == SVR_RF_DATA ? data_secondary.size() : pilot_secondary.size();
      int index;
      if (length == 0) return 1;
      index = int'(epoch_count % longint'(length));
      if (component == SVR_RF_DATA) return data_secondary[index] ? -1 : 1;
      return pilot_secondary[index] ? -1 : 1;
    endfunction

    // Data symbol and secondary chip together, the sign carried by one component
    function int component_sign_at(longint epoch_count, svr_rf_comp_e component);
      int sign = secondary_sign_at(epoch_count, component);
      return component == SVR_RF_DATA ? sign * data_sign_at(epoch_count) : sign;
    endfunction

    function int data_sign(longint n);
      return data_sign_at(code_epoch(n));
    endfunction

    function int secondary_sign(longint n, svr_rf_comp_e component);
      return secondary_sign_at(code_epoch(n), component);
    endfunction

    // Code chip times subcarrier at a code phase, without amplitude or signs
    function real waveform(svr_rf_comp_e component, real phase);
      int         index = $rtoi(phase);
      logic [3:0] part  = 4'($rtoi((phase - index) * SubchipParts));
      real level = component == SVR_RF_DATA ? data_subcarrier[part] : pilot_subcarrier[part];
      return chip(component, index) * level;
    endfunction

    // SAMPLE RECURRENCE
    local function void update_signs();
      data_gain  = data_amplitude * component_sign_at(epoch, SVR_RF_DATA);
      pilot_gain = has_pilot ? pilot_amplitude * component_sign_at(epoch, SVR_RF_PILOT) : 0.0;
    endfunction

    // Forward differences of the cubic phase laws, expanded around sample n
    local function void anchor(longint n);
      real t     = real'(n) / SampleRate;
      real rate  = doppler_rate + doppler_jerk * t;
      real bend  = rate / (2.0 * SampleRate * SampleRate);
      real twist = doppler_jerk / (6.0 * SampleRate * SampleRate * SampleRate);
      real first = code_rate(n) / SampleRate;

      code_truth(n, epoch, code_position);
      code_step  = first + (bend + twist) / carrier_ratio;
      code_step2 = (2.0 * bend + 6.0 * twist) / carrier_ratio;
      code_step3 = 6.0 * twist / carrier_ratio;

      first            = carrier_freq(n) / SampleRate;
      carrier_position = wrap_cycles(carrier_phase(n));
      carrier_step     = first + bend + twist;
      carrier_step2    = 2.0 * bend + 6.0 * twist;
      carrier_step3    = 6.0 * twist;

      update_signs();
      next_index   = n;
      anchor_count = 0;
    endfunction

    local function void realign(longint n);
      longint epoch_count;
      real    phase;
      real    error;

      code_truth(n, epoch_count, phase);
      error = real'(epoch - epoch_count) * code_length + (code_position - phase);
      if (error < 0.0) error = -error;
      if (error > max_code_drift) max_code_drift = error;
      error = carrier_position - wrap_cycles(carrier_phase(n));
      error -= $floor(error + 0.5);
      if (error < 0.0) error = -error;
      if (error > max_carrier_drift) max_carrier_drift = error;
      anchor(n);
    endfunction

    // Adds this sample to the band's sums
    function void step(longint n, inout real sum_i, inout real sum_q);
      int         index;
      logic [3:0] part;
      real        value_data;
      real value_pilot;
      real cosine;
      real sine;

      if (!enabled) return;
      if (n != next_index) anchor(n);

      // Modulation
      index       = $rtoi(code_position);
      part        = 4'($rtoi((code_position - index) * SubchipParts));
      value_data  = data_bits[index] ? -data_gain : data_gain;
      value_data *= data_subcarrier[part];
      value_pilot = 0.0;
      if (has_pilot) begin
        value_pilot  = pilot_bits[index] ? -pilot_gain : pilot_gain;
        value_pilot *= pilot_subcarrier[part];
      end

      // Carrier
      rotor(carrier_position, cosine, sine);
      if (pilot_quadrature) begin
        sum_i += value_data * cosine - value_pilot * sine;
        sum_q += value_data * sine + value_pilot * cosine;
      end else begin
        sum_i += (value_data + value_pilot) * cosine;
        sum_q += (value_data + value_pilot) * sine;
      end

      // Advance
      code_position += code_step;
      code_step     += code_step2;
      code_step2    += code_step3;
      if (code_position >= code_length) begin
        code_position -= code_length;
        epoch += 1;
        update_signs();
      end
      carrier_position += carrier_step;
      carrier_step     += carrier_step2;
      carrier_step2    += carrier_step3;
      if (carrier_position >= 1.0) carrier_position -= 1.0;
      else if (carrier_position < 0.0) carrier_position += 1.0;

      next_index = n + 1;
      anchor_count += 1;
      if (anchor_count == AnchorSamples) realign(next_index);
    endfunction
  endclass

  // BAND
  class svr_rf_band;
    real             if_hz;
    real             noise_sigma = 1.0;     // per rail, analog units
    real             full_scale;            // analog level of 8 LSB at code 32
    int              strobe_phase;          // 0, 1 or 2 in the 3-clock period
    svr_rf_sat       sats[];
    longint unsigned seed;

    bit              cw_on;
    real             cw_hz;
    real             cw_jn_db;              // tone power over complex noise power
    real             cw_phase0;             // cycles
    real             cw_rate;               // Hz/s
    bit              cw2_on;                // second tone, fixed frequency
    real             cw2_hz;
    real             cw2_jn_db;

    bit              pulse_on;
    longint          pulse_start;           // samples
    longint          pulse_period = 3274;
    longint          pulse_width  = 115;
    real             pulse_amplitude = 40.0;  // analog units
    real             pulse_hz;

    int              missing_count;
    int              extra_count;
    real             analog_i;              // last ADC input before the gain
    real             analog_q;
    logic [3:0]      port_i;
    logic [3:0]      port_q;
    longint          port_index;

    local svr_rf_rng noise;
    local real       gain_table[64];
    local bit        missing_armed;
    local bit        extra_armed;
    local longint    extra_cycle = -1;

    function new(longint unsigned noise_seed);
      build_tables();
      seed  = noise_seed;
      noise = new(seed);
      sats  = new[MaxSats];
      for (int code = 0; code < 64; code++) gain_table[code] = 10.0 ** ((code - 32) / 20.0);
      set_sigma_lsb(2.0);
    endfunction

    function void set_sigma_lsb(real lsb);
      full_scale = 8.0 * noise_sigma / lsb;
    endfunction

    function void set_if(real hz);
      if_hz = hz;
      foreach (sats[k]) if (sats[k] != null) attach(k, sats[k]);
    endfunction

    function void attach(int slot, svr_rf_sat sat);
      sat.if_hz       = if_hz;
      sat.noise_sigma = noise_sigma;
      sat.commit();
      sats[slot] = sat;
    endfunction

    function void detach(int slot);
      sats[slot] = null;
    endfunction

    function void arm_slip(svr_rf_slip_e kind);
      if (kind == SVR_RF_SLIP_MISSING) missing_armed = 1'b1;
      else extra_armed = 1'b1;
    endfunction

    function void restart();
      noise.reseed(seed);
      missing_armed = 1'b0;
      extra_armed   = 1'b0;
      extra_cycle   = -1;
      missing_count = 0;
      extra_count   = 0;
    endfunction

    function void synthesize(longint n);
      real sum_i = 0.0;
      real sum_q = 0.0;
      real first;
      real second;

      // Satellites
      // Each access through a class handle costs Verilator a reference count, so
      // every satellite is reached once per sample.
      foreach (sats[k]) if (sats[k] != null) sats[k].step(n, sum_i, sum_q);

      // Noise
      noise.gaussian_pair(first, second);
      sum_i += noise_sigma * first;
      sum_q += noise_sigma * second;

      // Interferers
      if (cw_on) begin
        real amplitude = noise_sigma * $sqrt(2.0 * 10.0 ** (cw_jn_db / 10.0));
        real t = real'(n) / SampleRate;
        rotor(wrap_cycles(cw_phase0 + cw_hz * t + cw_rate * t * t / 2.0), first, second);
        sum_i += amplitude * first;
        sum_q += amplitude * second;
      end
      if (cw2_on) begin
        real amplitude = noise_sigma * $sqrt(2.0 * 10.0 ** (cw2_jn_db / 10.0));
        rotor(wrap_cycles(0.6 + cw2_hz * real'(n) / SampleRate), first, second);
        sum_i += amplitude * first;
        sum_q += amplitude * second;
      end
      if (pulse_on && in_pulse(n)) begin
        rotor(wrap_cycles(0.125 + pulse_hz * real'(n) / SampleRate), first, second);
        sum_i += pulse_amplitude * first;
        sum_q += pulse_amplitude * second;
      end

      analog_i = sum_i;
      analog_q = sum_q;
    endfunction

    function bit in_pulse(longint n);
      return n >= pulse_start && (n - pulse_start) % pulse_period < pulse_width;
    endfunction

    // Round to nearest, clip at -8 and +7
    function logic [3:0] quantize(real value, real gain);
      real level = $floor(value * gain * 8.0 / full_scale + 0.5);
      if (level > 7.0) level = 7.0;
      if (level < -8.0) level = -8.0;
      return 4'($rtoi(level));
    endfunction

    // One clock of the band, returns the strobe
    function bit tick(longint cycle, logic [5:0] gain_code);
      if (cycle == extra_cycle) begin
        extra_cycle = -1;
        extra_count += 1;
        return 1'b1;
      end
      if (int'(cycle % 3) != strobe_phase) return 1'b0;

      port_index = cycle / 3;
      synthesize(port_index);
      port_i = quantize(analog_i, gain_table[gain_code]);
      port_q = quantize(analog_q, gain_table[gain_code]);

      // Slips
      if (missing_armed) begin
        missing_armed = 1'b0;
        missing_count += 1;
        return 1'b0;
      end
      if (extra_armed) begin
        extra_armed = 1'b0;
        extra_cycle = cycle + 1;
      end
      return 1'b1;
    endfunction
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
