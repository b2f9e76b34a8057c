module svr_dfe_tb;

  import svr_pkg::*;
  import svr_dfe_ref_pkg::*;
  import svr_rf_pkg::*;

  parameter int Bands = 2;

  localparam svr_cfg_t Cfg = Bands == 1 ? SvrCfgSmall : SvrCfgDefault;
  localparam int Ring = 16;
  localparam int BandBase = 32'h0_2000;
  localparam int NotchSettle = 20000;  // samples until |z| of the first notch reaches 0.9
  localparam int NotchTwoSettle = 40000;  // samples until each notch holds a tone of its own
  localparam real NotchTolerance = 20.0e3;  // Hz, every read once settled
  localparam int AgcStepWindows = 30;
  localparam real StepGain = 3.1623;  // +10 dB
  localparam real AgcRmsLow = 1.69;  // the marks' rms band widened by one code step
  localparam real AgcRmsHigh = 2.38;

  // Register offsets as the unit note lists them
  localparam int DcCtrl = 32'h00;
  localparam int DcEst = 32'h04;
  localparam int BlankCtrl = 32'h08;
  localparam int BlankThresh = 32'h0C;
  localparam int BlankCount = 32'h10;
  localparam int SlipCount = 32'h14;
  localparam int Notch0Ctrl = 32'h20;
  localparam int Notch0Zero = 32'h24;
  localparam int Notch1Ctrl = 32'h28;
  localparam int Notch1Zero = 32'h2C;
  localparam int QuantScale = 32'h30;
  localparam int AgcCtrl = 32'h40;
  localparam int AgcWindow = 32'h44;
  localparam int AgcLow = 32'h48;
  localparam int AgcHigh = 32'h4C;
  localparam int AgcStatus = 32'h50;
  localparam bit [31:0] NotchOn = 32'h0007_0601;  // enabled at the reset step and pole

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5.091 clk = ~clk;

  // TIMEBASE
  svr_time_t time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else if (time_q.slot == 2'd2) begin
      time_q.slot   <= '0;
      time_q.sample <= time_q.sample + 1'b1;
    end else begin
      time_q.slot <= time_q.slot + 1'b1;
    end
  end

  // PORTS
  logic     [Bands-1:0]           rf_valid;
  logic     [Bands-1:0][RawW-1:0] rf_i;
  logic     [Bands-1:0][RawW-1:0] rf_q;
  logic     [Bands-1:0]           drive_valid;
  logic     [Bands-1:0][RawW-1:0] drive_i;
  logic     [Bands-1:0][RawW-1:0] drive_q;
  logic     [Bands-1:0]           port_valid;
  logic     [Bands-1:0][RawW-1:0] port_i;
  logic     [Bands-1:0][RawW-1:0] port_q;
  logic     [Bands-1:0][AgcW-1:0] agc_gain;
  logic     [Bands-1:0]           use_rf;
  svr_smp_t                       smp         [Bands];
  logic     [Bands-1:0]           slip;

  for (genvar band = 0; band < Bands; band++) begin : g_port
    assign port_valid[band] = use_rf[band] ? rf_valid[band] : drive_valid[band];
    assign port_i[band]     = use_rf[band] ? rf_i[band] : drive_i[band];
    assign port_q[band]     = use_rf[band] ? rf_q[band] : drive_q[band];
  end

  // REGISTER PORT
  logic         reg_req_valid;
  logic         reg_req_ready;
  svr_reg_req_t reg_req;
  logic         reg_rsp_valid;
  logic         reg_rsp_ready = 1'b1;
  svr_reg_rsp_t reg_rsp;

  // Responses meet random back-pressure
  always @(posedge clk) reg_rsp_ready <= $urandom_range(3) != 0;

  svr_dfe #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_i         (time_q),
      .smp_valid_i    (port_valid),
      .smp_i_i        (port_i),
      .smp_q_i        (port_q),
      .agc_gain_o     (agc_gain),
      .reg_req_valid_i(reg_req_valid),
      .reg_req_ready_o(reg_req_ready),
      .reg_req_i      (reg_req),
      .reg_rsp_valid_o(reg_rsp_valid),
      .reg_rsp_ready_i(reg_rsp_ready),
      .reg_rsp_o      (reg_rsp),
      .smp_o          (smp),
      .slip_o         (slip)
  );

  svr_rf_model #(
      .Bands(Bands),
      .Seed (7)
  ) u_rf (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_o(rf_valid),
      .smp_i_o    (rf_i),
      .smp_q_o    (rf_q),
      .agc_gain_i (agc_gain)
  );

  // The argument is not called band, which would resolve inside the model
  function automatic svr_rf_band rf_band(int which);
    return u_rf.band(which);
  endfunction

  // ERRORS
  int errors;

  function automatic void fail(string text);
    errors += 1;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endfunction

  // GAUSSIAN SOURCE
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic void gaussian(output real first, output real second);
    real radius = $sqrt(-2.0 * $ln(uniform()));
    real angle = 2.0 * Pi * uniform();
    first  = radius * $cos(angle);
    second = radius * $sin(angle);
  endfunction

  function automatic logic [RawW-1:0] quantize(real value);
    real level = $floor(value + 0.5);
    if (level > 7.0) level = 7.0;
    if (level < -8.0) level = -8.0;
    return RawW'($rtoi(level));
  endfunction

  // DIRECT STIMULUS
  // Each band gets its own strobe phase, slips and signal, all in LSB.
  typedef struct {
    bit silent;  // no strobes at all
    int phase;
    real missing_rate;
    real extra_rate;
    bit uniform_codes;  // codes -4 to 4 instead of a Gaussian
    bit odd_codes;  // LSB of every port code set, as a 3-bit converter delivers
    real sigma;
    real dc_i;
    real dc_q;
    real tone_amplitude;
    real tone_hz;
    real pulse_rate;
    int pulse_longest;
    real pulse_amplitude;
  } stimulus_t;

  stimulus_t stimulus[Bands];
  logic [2:0] plan[Bands];  // strobe per slot of the current period
  int pulse_left[Bands];
  real pulse_angle[Bands];
  longint injected_missing[Bands];
  longint injected_extra[Bands];
  bit drive_started[Bands];
  bit in_pulse[Bands];  // the last drawn sample carried a pulse
  bit [3:0] first_i[Bands][Ring];  // first strobe of each period
  bit [3:0] first_q[Bands][Ring];
  bit first_seen[Bands][Ring];
  bit pulse_ring[Bands][Ring];
  longint drawn[Bands];

  function automatic void stimulus_defaults(int band);
    stimulus[band] = '{
        silent: 1'b0,
        phase: 0,
        missing_rate: 0.0,
        extra_rate: 0.0,
        uniform_codes: 1'b0,
        odd_codes: 1'b0,
        sigma: 2.0,
        dc_i: 0.0,
        dc_q: 0.0,
        tone_amplitude: 0.0,
        tone_hz: 0.0,
        pulse_rate: 0.0,
        pulse_longest: 1,
        pulse_amplitude: 0.0
    };
  endfunction

  function automatic void draw(int band, output logic [RawW-1:0] value_i,
                               output logic [RawW-1:0] value_q);
    real noise_i;
    real noise_q;
    real angle;
    if (stimulus[band].uniform_codes) begin
      value_i = RawW'(int'($urandom_range(8)) - 4);
      value_q = RawW'(int'($urandom_range(8)) - 4);
      in_pulse[band] = 1'b0;
      return;
    end
    gaussian(noise_i, noise_q);
    noise_i = noise_i * stimulus[band].sigma + stimulus[band].dc_i;
    noise_q = noise_q * stimulus[band].sigma + stimulus[band].dc_q;
    angle   = 2.0 * Pi * stimulus[band].tone_hz * real'(drawn[band]) / SampleRate;
    noise_i += stimulus[band].tone_amplitude * $cos(angle);
    noise_q += stimulus[band].tone_amplitude * $sin(angle);
    if (pulse_left[band] == 0 && uniform() < stimulus[band].pulse_rate) begin
      pulse_left[band]  = 1 + int'($urandom_range(stimulus[band].pulse_longest - 1));
      pulse_angle[band] = 2.0 * Pi * uniform();
    end
    in_pulse[band] = pulse_left[band] > 0;
    if (in_pulse[band]) begin
      noise_i += stimulus[band].pulse_amplitude * $cos(pulse_angle[band]);
      noise_q += stimulus[band].pulse_amplitude * $sin(pulse_angle[band]);
      pulse_left[band] -= 1;
    end
    value_i = quantize(noise_i) | RawW'(stimulus[band].odd_codes);
    value_q = quantize(noise_q) | RawW'(stimulus[band].odd_codes);
    drawn[band] += 1;
  endfunction

  // Strobes are driven at the falling edge for the clock that follows
  task automatic drive_clock();
    if (!rst_n) begin
      drive_valid <= '0;
      for (int band = 0; band < Bands; band++) begin
        plan[band]          = '0;
        pulse_left[band]    = 0;
        drive_started[band] = 1'b0;
        drawn[band]         = 0;
      end
    end else begin
      for (int band = 0; band < Bands; band++) begin
        int slot = int'(time_q.slot);
        int index = int'(time_q.sample % Ring);
        if (slot == 0) begin
          plan[band] = 3'b000;
          plan[band][stimulus[band].phase] = 1'b1;
          if (stimulus[band].silent) begin
            plan[band] = 3'b000;
          end else if (drive_started[band] && uniform() < stimulus[band].missing_rate) begin
            plan[band] = 3'b000;
            injected_missing[band] += 1;
          end else if (uniform() < stimulus[band].extra_rate) begin
            int extras = 1 + int'($urandom_range(1));
            for (int other = 1; other <= extras; other++) begin
              plan[band][(stimulus[band].phase+other)%3] = 1'b1;
            end
            injected_extra[band] += extras;
          end
          first_seen[band][index] = 1'b0;
        end
        if (plan[band][slot]) begin
          logic [RawW-1:0] value_i;
          logic [RawW-1:0] value_q;
          draw(band, value_i, value_q);
          drive_i[band] <= value_i;
          drive_q[band] <= value_q;
          if (!first_seen[band][index]) begin
            first_i[band][index]    = value_i;
            first_q[band][index]    = value_q;
            pulse_ring[band][index] = in_pulse[band];
          end
          first_seen[band][index] = 1'b1;
          drive_started[band]     = 1'b1;
        end
        drive_valid[band] <= plan[band][slot];
      end
    end
  endtask

  always @(negedge clk) drive_clock();

  // REFERENCE MODEL AND CHECKS
  svr_dfe_ref model[Bands];
  ref_smp_t expect_smp[Bands][Ring];
  int expect_gain[Bands][Ring];
  bit expect_slip[Bands][Ring];
  bit expect_rsp_error[$];
  bit [31:0] expect_rsp_data[$];
  bit check_passthrough;  // outputs equal the first strobe, four periods later
  int code_seen[Bands][2][8];
  longint pulse_samples[Bands];
  longint pulse_missed[Bands];

  // Tone measurement over a window of samples
  bit measure_on;
  real tone_hz[Bands];
  longint measure_from;
  longint measure_to;
  real in_sum_re[Bands];
  real in_sum_im[Bands];
  real in_power[Bands];
  real out_sum_re[Bands];
  real out_sum_im[Bands];
  real out_power[Bands];
  longint in_count[Bands];
  longint out_count[Bands];
  real level_sum[Bands][2];

  initial begin
    for (int band = 0; band < Bands; band++) model[band] = new();
  end

  // With the scale at 512 a port value k leaves as one of the two levels
  // next to 2k, whichever the carried error picks.
  function automatic bit passed(logic [RawW-1:0] port, logic [QuantW-1:0] code);
    int value = int'($signed(port));
    int level = 2 * int'($signed(code)) + 1;
    return level == 2 * value - 1 || level == 2 * value + 1 || (value > 3 && level == 7)
        || (value < -3 && level == -7);
  endfunction

  function automatic void measure_clear();
    for (int band = 0; band < Bands; band++) begin
      in_sum_re[band]  = 0.0;
      in_sum_im[band]  = 0.0;
      in_power[band]   = 0.0;
      out_sum_re[band] = 0.0;
      out_sum_im[band] = 0.0;
      out_power[band]  = 0.0;
      in_count[band]   = 0;
      out_count[band]  = 0;
      level_sum[band]  = '{0.0, 0.0};
    end
  endfunction

  function automatic void accumulate(int band, longint index, real value_re, real value_im,
                                     bit output_side);
    real angle = -2.0 * Pi * tone_hz[band] * real'(index) / SampleRate;
    real rot_re = value_re * $cos(angle) - value_im * $sin(angle);
    real rot_im = value_re * $sin(angle) + value_im * $cos(angle);
    if (output_side) begin
      out_sum_re[band] += rot_re;
      out_sum_im[band] += rot_im;
      out_power[band] += value_re * value_re + value_im * value_im;
      out_count[band] += 1;
      level_sum[band][0] += value_re;
      level_sum[band][1] += value_im;
    end else begin
      in_sum_re[band] += rot_re;
      in_sum_im[band] += rot_im;
      in_power[band] += value_re * value_re + value_im * value_im;
      in_count[band] += 1;
    end
  endfunction

  // Tone over the rest, in dB
  function automatic real tone_ratio(real sum_re, real sum_im, real power, longint count);
    real tone = (sum_re * sum_re + sum_im * sum_im) / (real'(count) * real'(count));
    real rest = power / real'(count) - tone;
    return 10.0 * $log10(tone / rest);
  endfunction

  // Register requests are predicted at their handshake
  function automatic void predict_request();
    int        band = int'(reg_req.addr[11:8]);
    int        offset = int'(reg_req.addr[7:0]);
    bit        error;
    bit [31:0] data = '0;
    if (reg_req.addr[19:12] != 8'h02 || band >= Bands) begin
      error = 1'b1;
    end else if (reg_req.write) begin
      error = svr_dfe_ref::is_status(offset) ? 1'b0 :
          model[band].write(offset, reg_req.wdata, reg_req.strb);
    end else begin
      data = model[band].read(offset, error);
    end
    expect_rsp_error.push_back(error);
    expect_rsp_data.push_back(data);
  endfunction

  // Outputs of one band in this clock
  function automatic void check_outputs(int band, longint period, int slot);
    ref_smp_t wanted = '{blank: 1'b1, i: 0, q: 0};
    int       gain_wanted = 32;
    bit       slip_wanted = slot == 0 && period >= 1 && expect_slip[band][int'((period-1)%Ring)];
    int       got_i = int'($signed(smp[band].i));
    int       got_q = int'($signed(smp[band].q));

    if (period >= 4) wanted = expect_smp[band][int'((period-4)%Ring)];
    if (period >= 2) gain_wanted = expect_gain[band][int'((period-2)%Ring)];
    if (smp[band].blank != wanted.blank || got_i != wanted.i || got_q != wanted.q) begin
      fail($sformatf(
           "band %0d period %0d: sample %b/%0d/%0d, model %b/%0d/%0d",
           band,
           period,
           smp[band].blank,
           got_i,
           got_q,
           wanted.blank,
           wanted.i,
           wanted.q
           ));
    end
    if (int'(agc_gain[band]) != gain_wanted) begin
      fail($sformatf(
           "band %0d period %0d: gain %0d, model %0d", band, period, agc_gain[band], gain_wanted));
    end
    if (slip[band] != slip_wanted) begin
      fail($sformatf(
           "band %0d period %0d slot %0d: slip %b, model %b",
           band,
           period,
           slot,
           slip[band],
           slip_wanted
           ));
    end
  endfunction

  // Statistics of the sample now at the output, once per period
  function automatic void observe_output(int band, longint period);
    int  late = int'((period - 4) % Ring);
    bit  driven = !use_rf[band] && first_seen[band][late];
    bit  clean;
    real level_i = real'(2 * int'($signed(smp[band].i)) + 1);
    real level_q = real'(2 * int'($signed(smp[band].q)) + 1);

    if (check_passthrough && driven) begin
      clean = !smp[band].blank && passed(first_i[band][late], smp[band].i) &&
          passed(first_q[band][late], smp[band].q);
      if (!clean) begin
        fail($sformatf(
             "band %0d period %0d: output is not the port sample of period %0d",
             band,
             period,
             period - 4
             ));
      end
    end
    if (!smp[band].blank) begin
      code_seen[band][0][smp[band].i] += 1;
      code_seen[band][1][smp[band].q] += 1;
    end
    if (driven && pulse_ring[band][late]) begin
      pulse_samples[band] += 1;
      if (!smp[band].blank) pulse_missed[band] += 1;
    end
    if (measure_on && period - 4 >= measure_from && period - 4 < measure_to && !smp[band].blank) begin
      accumulate(band, period - 4, level_i, level_q, 1'b1);
    end
  endfunction

  // The model takes the sample of the period that ends in this clock
  function automatic void finish_band(int band, longint period);
    int       index = int'(period % Ring);
    int       raw_i = model[band].take_i;
    int       raw_q = model[band].take_q;
    bit       present = model[band].strobes > 0;
    ref_smp_t out;
    bit       slipped;

    model[band].finish_period(out, slipped);
    expect_smp[band][index]  = out;
    expect_gain[band][index] = model[band].gain;
    expect_slip[band][index] = slipped;
    if (measure_on && present && period >= measure_from && period < measure_to) begin
      accumulate(band, period, real'(raw_i), real'(raw_q), 1'b0);
    end
  endfunction

  function automatic void monitor_clock();
    longint period = longint'(time_q.sample);
    int     slot = int'(time_q.slot);

    if (!rst_n) begin
      for (int band = 0; band < Bands; band++) model[band].reset();
      expect_rsp_error.delete();
      expect_rsp_data.delete();
      return;
    end

    if (reg_req_valid && reg_req_ready) predict_request();
    for (int band = 0; band < Bands; band++) begin
      if (port_valid[band]) model[band].strobe(port_i[band], port_q[band]);
      check_outputs(band, period, slot);
      if (slot == 0 && period >= 4) observe_output(band, period);
      if (slot == 2) finish_band(band, period);
    end
  endfunction

  always @(posedge clk) monitor_clock();

  // REGISTER ACCESS
  // Requests are set at the falling edge. The handshake is the next rising
  // edge at which ready is high. The response is read in the clock in which
  // it is both valid and ready.
  task automatic reg_access(input bit write, input int address, input bit [31:0] data,
                            input bit [3:0] strb, output bit [31:0] rdata, output bit error);
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = RegAddrW'(address);
    reg_req.wdata = data;
    reg_req.strb  = strb;
    while (!reg_req_ready) @(negedge clk);
    @(negedge clk);
    reg_req_valid = 1'b0;
    while (!reg_rsp_valid || !reg_rsp_ready) @(negedge clk);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    if (expect_rsp_error.size() == 0) begin
      fail("register response without a request");
    end else begin
      bit        wanted_error = expect_rsp_error.pop_front();
      bit [31:0] wanted_data = expect_rsp_data.pop_front();
      if (error != wanted_error || rdata != wanted_data) begin
        fail($sformatf(
             "register %s 0x%05x: data 0x%08x error %b, model 0x%08x error %b",
             write ? "write" : "read",
             address,
             rdata,
             error,
             wanted_data,
             wanted_error
             ));
      end
    end
  endtask

  task automatic reg_write(int band, int offset, bit [31:0] data);
    bit [31:0] rdata;
    bit        error;
    reg_access(1'b1, BandBase + 32'h100 * band + offset, data, 4'hF, rdata, error);
    if (error) fail($sformatf("band %0d write 0x%02x refused", band, offset));
  endtask

  task automatic reg_read(int band, int offset, output bit [31:0] data);
    bit error;
    reg_access(1'b0, BandBase + 32'h100 * band + offset, '0, 4'h0, data, error);
    if (error) fail($sformatf("band %0d read 0x%02x refused", band, offset));
  endtask

  task automatic run_periods(int count);
    repeat (3 * count) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    reg_req_valid = 1'b0;
    reg_req = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void clear_tallies();
    for (int band = 0; band < Bands; band++) begin
      injected_missing[band] = 0;
      injected_extra[band]   = 0;
      pulse_samples[band]    = 0;
      pulse_missed[band]     = 0;
      for (int rail = 0; rail < 2; rail++) code_seen[band][rail] = '{default: 0};
    end
  endfunction

  // TESTS
  // REGISTER HELPERS
  function automatic int band_address(int band, int offset);
    return BandBase + 32'h100 * band + offset;
  endfunction

  task automatic probe(bit write, int address, bit [31:0] data, bit [3:0] strb, bit wanted_error);
    bit [31:0] rdata;
    bit        error;
    reg_access(write, address, data, strb, rdata, error);
    if (error != wanted_error) begin
      fail(
          $sformatf(
          "%s 0x%05x: error %b, expected %b", write ? "write" : "read", address, error, wanted_error
          ));
    end
  endtask

  task automatic expect_read(int band, int offset, bit [31:0] wanted);
    bit [31:0] data;
    reg_read(band, offset, data);
    if (data != wanted) begin
      fail($sformatf(
           "band %0d offset 0x%02x: read 0x%08x, expected 0x%08x", band, offset, data, wanted));
    end
  endtask

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real signed_half(bit [15:0] value);
    return real'($signed(value));
  endfunction

  function automatic real zero_radius(bit [31:0] data);
    return $sqrt(signed_half(data[15:0]) ** 2 + signed_half(data[31:16]) ** 2) / 16384.0;
  endfunction

  // Frequency of a zero read from a NOTCHx_ZERO register
  function automatic real zero_hz(bit [31:0] data);
    return $atan2(signed_half(data[31:16]), signed_half(data[15:0])) * SampleRate / (2.0 * Pi);
  endfunction

  // REGS
  task automatic test_regs();
    int offsets[16] = '{
        DcCtrl,
        DcEst,
        BlankCtrl,
        BlankThresh,
        BlankCount,
        SlipCount,
        Notch0Ctrl,
        Notch0Zero,
        Notch1Ctrl,
        Notch1Zero,
        QuantScale,
        AgcCtrl,
        AgcWindow,
        AgcLow,
        AgcHigh,
        AgcStatus
    };
    bit [31:0] resets[16] = '{
        32'h0000_0C01,
        0,
        0,
        32'd192,
        0,
        0,
        32'h0007_0600,
        0,
        32'h0007_0600,
        0,
        32'd384,
        32'h0003_2000,
        32'd4096,
        32'd512,
        32'd768,
        32'd32
    };
    int writable[11] = '{
        DcCtrl,
        BlankCtrl,
        BlankThresh,
        Notch0Ctrl,
        Notch1Ctrl,
        QuantScale,
        AgcCtrl,
        AgcWindow,
        AgcLow,
        AgcHigh,
        BlankCount
    };
    int unlisted[6] = '{32'h18, 32'h1C, 32'h34, 32'h54, 32'hFC, 32'h01};
    int read_only[4] = '{DcEst, Notch0Zero, Notch1Zero, AgcStatus};
    bit [31:0] data;

    for (int band = 0; band < Bands; band++) stimulus[band].silent = 1'b1;
    reset_dut();
    run_periods(4);

    // Reset values
    for (int band = 0; band < Bands; band++) begin
      foreach (offsets[k]) expect_read(band, offsets[k], resets[k]);
    end

    // Byte strobes
    probe(1'b1, band_address(0, DcCtrl), 32'hFFFF_FFFF, 4'b0010, 1'b0);
    expect_read(0, DcCtrl, 32'h0000_0F01);
    probe(1'b1, band_address(0, DcCtrl), 32'h0000_0000, 4'b0001, 1'b0);
    expect_read(0, DcCtrl, 32'h0000_0F00);
    probe(1'b1, band_address(0, AgcCtrl), 32'h00FF_FFFF, 4'b0100, 1'b0);
    expect_read(0, AgcCtrl, 32'h000F_2000);

    // Writes to read-only registers answer OKAY and change nothing
    for (int band = 0; band < Bands; band++) begin
      foreach (read_only[k]) begin
        bit [31:0] held;
        reg_read(band, read_only[k], held);
        probe(1'b1, band_address(band, read_only[k]), 32'h1234_5678, 4'hF, 1'b0);
        expect_read(band, read_only[k], held);
      end
    end

    // Refused accesses
    for (int band = 0; band < Bands; band++) begin
      foreach (unlisted[k]) begin
        probe(1'b0, band_address(band, unlisted[k]), '0, 4'h0, 1'b1);
        probe(1'b1, band_address(band, unlisted[k]), '1, 4'hF, 1'b1);
      end
    end
    probe(1'b0, band_address(Bands, DcCtrl), '0, 4'h0, 1'b1);
    probe(1'b1, band_address(Bands, DcCtrl), '1, 4'hF, 1'b1);
    probe(1'b0, band_address(15, DcCtrl), '0, 4'h0, 1'b1);
    probe(1'b0, 32'h0_3000, '0, 4'h0, 1'b1);
    probe(1'b0, 32'h0_1000, '0, 4'h0, 1'b1);

    // Random writes with random strobes, read back through the model
    repeat (300) begin
      int band = int'($urandom_range(Bands - 1));
      int offset = writable[$urandom_range(10)];
      probe(1'b1, band_address(band, offset), $urandom, 4'($urandom), 1'b0);
      reg_read(band, offset, data);
    end

    // Counters count, saturate and clear
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      stimulus[band].silent       = 1'b0;
      stimulus[band].missing_rate = 0.05;
      stimulus[band].extra_rate   = 0.05;
      stimulus[band].sigma        = 3.0;
      reg_write(band, BlankThresh, 32'd40);
      reg_write(band, BlankCtrl, 32'h0003_0001);
    end
    run_periods(3000);
    for (int band = 0; band < Bands; band++) begin
      stimulus[band].missing_rate = 0.0;
      stimulus[band].extra_rate   = 0.0;
      reg_write(band, BlankCtrl, 32'h0);
    end
    run_periods(8);
    for (int band = 0; band < Bands; band++) begin
      reg_read(band, SlipCount, data);
      if (data[15:0] == 0 || data[31:16] == 0) fail($sformatf("band %0d: no slips counted", band));
      reg_read(band, BlankCount, data);
      if (data == 0) fail($sformatf("band %0d: no blanked samples counted", band));
      reg_write(band, SlipCount, 32'h0);
      reg_write(band, BlankCount, 32'h0);
      expect_read(band, SlipCount, 32'h0);
      expect_read(band, BlankCount, 32'h0);
    end
  endtask

  // RETIMING
  task automatic test_retime();
    bit [31:0] data;
    for (int band = 0; band < Bands; band++) stimulus[band].uniform_codes = 1'b1;
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, DcCtrl, 32'h0);
      reg_write(band, QuantScale, 32'd512);
    end
    run_periods(8);
    check_passthrough = 1'b1;

    // Every phase on every band, changed between runs without a reset
    for (int round = 0; round < 9; round++) begin
      for (int band = 0; band < Bands; band++) begin
        stimulus[band].phase = round < 3 ? (round + band) % 3 : int'($urandom_range(2));
      end
      run_periods(1500);
    end
    check_passthrough = 1'b0;

    for (int band = 0; band < Bands; band++) begin
      reg_read(band, SlipCount, data);
      if (data != 0) fail($sformatf("band %0d: slips counted on a clean strobe", band));
    end
  endtask

  // SLIPS
  task automatic test_slips();
    bit [31:0] data;
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      stimulus[band].phase        = int'($urandom_range(2));
      stimulus[band].missing_rate = 0.02;
      stimulus[band].extra_rate   = 0.02;
    end
    run_periods(20000);
    for (int band = 0; band < Bands; band++) begin
      stimulus[band].missing_rate = 0.0;
      stimulus[band].extra_rate   = 0.0;
    end
    run_periods(8);
    for (int band = 0; band < Bands; band++) begin
      reg_read(band, SlipCount, data);
      $display("band %0d: %0d missing, %0d dropped counted, %0d and %0d injected", band,
               data[15:0], data[31:16], injected_missing[band], injected_extra[band]);
      if (longint'(data[15:0]) != injected_missing[band] ||
            longint'(data[31:16]) != injected_extra[band] || injected_missing[band] == 0 ||
            injected_extra[band] == 0) begin
        fail($sformatf("band %0d: slip count differs from the injected slips", band));
      end
    end
  endtask

  // DC REMOVAL
  task automatic test_dc();
    real        offset_i[2] = '{1.25, -2.0};
    real        offset_q[2] = '{-0.75, 0.5};
    real        sigma   [2] = '{1.5, 1.0};
    bit  [31:0] data;

    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      stimulus[band].sigma = sigma[band];
      stimulus[band].dc_i  = offset_i[band];
      stimulus[band].dc_q  = offset_q[band];
      reg_write(band, DcCtrl, 32'h0000_0801);
    end
    run_periods(5000);
    for (int band = 0; band < Bands; band++) reg_write(band, DcCtrl, 32'h0000_0C01);
    run_periods(30000);

    measure_clear();
    measure_from = longint'(time_q.sample) + 8;
    measure_to   = measure_from + 16384;
    measure_on   = 1'b1;
    for (int band = 0; band < Bands; band++) tone_hz[band] = 0.0;
    run_periods(16384 + 16);
    measure_on = 1'b0;

    for (int band = 0; band < Bands; band++) begin
      real estimate_i;
      real estimate_q;
      real mean_i = level_sum[band][0] / real'(out_count[band]);
      real mean_q = level_sum[band][1] / real'(out_count[band]);
      reg_read(band, DcEst, data);
      estimate_i = signed_half(data[15:0]) / 256.0;
      estimate_q = signed_half(data[31:16]) / 256.0;
      $display("band %0d: estimate %.3f %.3f LSB for %.3f %.3f, output mean %.3f %.3f levels",
               band, estimate_i, estimate_q, offset_i[band], offset_q[band], mean_i, mean_q);
      if (absolute(
              estimate_i - offset_i[band]
          ) > 0.08 || absolute(
              estimate_q - offset_q[band]
          ) > 0.08) begin
        fail($sformatf("band %0d: DC estimate off", band));
      end
      if (absolute(mean_i) > 0.15 || absolute(mean_q) > 0.15)
        fail($sformatf("band %0d: output mean", band));
    end
  endtask

  // PULSE BLANKING
  task automatic test_blank();
    int        hold [2];
    bit [31:0] data;

    if (Bands > 1) begin
      svr_rf_band rf = rf_band(1);
      use_rf[1]       = 1'b1;
      rf.pulse_on     = 1'b1;
      rf.pulse_start  = longint'($urandom_range(2000));
      rf.pulse_period = longint'(300 + $urandom_range(3000));
      rf.pulse_width  = longint'(20 + $urandom_range(150));
      rf.pulse_hz     = 1.0e6 * (real'($urandom_range(2000)) / 100.0 - 10.0);
    end
    stimulus[0].sigma           = 1.0;
    stimulus[0].tone_amplitude  = 1.0;
    stimulus[0].tone_hz         = 1.7e6;
    stimulus[0].pulse_rate      = 0.004;
    stimulus[0].pulse_longest   = 50;
    stimulus[0].pulse_amplitude = 7.0;
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      hold[band] = 8 + int'($urandom_range(32));
      reg_write(band, BlankThresh, band == 0 ? 32'd64 : 32'd100);
      reg_write(band, BlankCtrl, (32'(hold[band]) << 16) | 32'h1);
      reg_write(band, Notch0Ctrl, NotchOn);
      reg_write(band, Notch1Ctrl, NotchOn);
    end
    run_periods(40000);

    for (int band = 0; band < Bands; band++) begin
      reg_read(band, BlankCount, data);
      $display("band %0d: hold %0d, %0d samples blanked", band, hold[band], data);
      if (data == 0) fail($sformatf("band %0d: nothing blanked", band));
    end
    $display("band 0: %0d pulse samples, %0d passed unblanked", pulse_samples[0], pulse_missed[0]);
    if (pulse_samples[0] < 1000 || real'(pulse_missed[0]) > 0.01 * real'(pulse_samples[0])) begin
      fail("band 0: pulses not blanked");
    end
  endtask

  // OUTPUT MEAN
  // Odd port codes sit on a grid of two LSB. Without the carried error the
  // reset scale gave a mean of -0.23 levels here, which a search capture
  // shows as a line on every whole row.
  task automatic test_quant_mean();
    real sigma[2] = '{2.0, 1.5};
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      stimulus[band].sigma     = sigma[band];
      stimulus[band].odd_codes = 1'b1;
    end
    run_periods(30000);

    measure_clear();
    measure_from = longint'(time_q.sample) + 8;
    measure_to   = measure_from + 65536;
    measure_on   = 1'b1;
    for (int band = 0; band < Bands; band++) tone_hz[band] = 0.0;
    run_periods(65536 + 16);
    measure_on = 1'b0;

    for (int band = 0; band < Bands; band++) begin
      real mean_i = level_sum[band][0] / real'(out_count[band]);
      real mean_q = level_sum[band][1] / real'(out_count[band]);
      $display("band %0d: odd codes at %.1f LSB rms, output mean %.4f %.4f levels over %0d samples", band,
               sigma[band], mean_i, mean_q, out_count[band]);
      if (out_count[band] < 65536) fail($sformatf("band %0d: %0d samples measured", band, out_count[band]));
      if (absolute(mean_i) > 0.05 || absolute(mean_q) > 0.05) fail($sformatf("band %0d: output mean", band));
    end
  endtask

  // REQUANTIZATION
  task automatic test_quant();
    int scales[4] = '{0, 1, 1023, 0};
    reset_dut();
    for (int step = 0; step < 16; step++) begin
      for (int band = 0; band < Bands; band++) begin
        int scale = step < 3 ? scales[step] : int'($urandom_range(1023));
        reg_write(band, QuantScale, 32'(scale));
      end
      run_periods(1200 + int'($urandom_range(100)));
    end
    for (int band = 0; band < Bands; band++) begin
      for (int code = 0; code < 8; code++) begin
        if (code_seen[band][0][code] == 0 || code_seen[band][1][code] == 0) begin
          fail($sformatf("band %0d: code %0d never produced", band, code));
        end
      end
    end
  endtask

  // GAIN CONTROL
  // One power step: the code must reach its final value within one window
  // per code step plus one, and settle at the rms level of the marks.
  task automatic agc_step(int band, real sigma_lsb, int steps);
    svr_rf_band rf = rf_band(band);
    int         codes              [AgcStepWindows];
    int         settled;
    real        rms;
    rf.set_sigma_lsb(sigma_lsb);
    for (int window = 0; window < AgcStepWindows; window++) begin
      run_periods(1024);
      codes[window] = int'(agc_gain[band]);
    end
    settled = 0;
    for (int window = 0; window < AgcStepWindows; window++) begin
      int miss = codes[window] - codes[AgcStepWindows-1];
      if (miss > 1 || miss < -1) settled = window + 1;
    end
    rms = sigma_lsb * 10.0 ** (real'(codes[AgcStepWindows-1] - 32) / 20.0);
    $display(
        "band %0d: step to %.2f LSB rms at code 32, code %0d within one step after %0d windows, %.2f LSB rms per rail",
        band, sigma_lsb, codes[AgcStepWindows-1], settled, rms);
    if (settled > steps + 1)
      fail($sformatf("band %0d: gain settled after %0d windows", band, settled));
    if (rms < AgcRmsLow || rms > AgcRmsHigh)
      fail($sformatf("band %0d: settled at %.2f LSB rms", band, rms));
  endtask

  task automatic test_agc();
    real        sigma    [2] = '{0.6, 6.0};
    int         low_code [2] = '{40, 19};
    int         high_code[2] = '{46, 25};
    int         previous [2];
    int         reversals[2];
    bit  [31:0] data;

    for (int band = 0; band < Bands; band++) begin
      svr_rf_band rf = rf_band(band);
      use_rf[band] = 1'b1;
      rf.set_sigma_lsb(sigma[band]);
    end
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, AgcWindow, 32'd1024);
      reg_write(band, AgcLow, 32'd128);
      reg_write(band, AgcHigh, 32'd192);
      previous[band]  = 32;
      reversals[band] = 0;
    end

    // Automatic steps toward the target band
    for (int window = 0; window < 30; window++) begin
      run_periods(1024);
      for (int band = 0; band < Bands; band++) begin
        int code = int'(agc_gain[band]);
        bit wrong = band == 0 ? code < previous[band] : code > previous[band];
        if (wrong && (code < low_code[band] || code > high_code[band])) reversals[band] += 1;
        previous[band] = code;
      end
    end
    for (int band = 0; band < Bands; band++) begin
      reg_read(band, AgcStatus, data);
      $display("band %0d: code %0d after 30 windows, last count %0d", band, data[5:0], data[31:8]);
      if (int'(data[5:0]) < low_code[band] || int'(data[5:0]) > high_code[band]) begin
        fail($sformatf(
             "band %0d: code %0d outside %0d to %0d",
             band,
             data[5:0],
             low_code[band],
             high_code[band]
             ));
      end
      if (reversals[band] != 0) fail($sformatf("band %0d: stepped away from the target", band));
    end

    // Power steps of +10 dB and back on band 0
    agc_step(0, sigma[0] * StepGain, 10);
    agc_step(0, sigma[0], 10);

    // Manual override and release
    reg_write(0, AgcCtrl, 32'h0003_1401);
    run_periods(3);
    if (agc_gain[0] != 6'd20) fail("manual code not on the output");
    run_periods(5000);
    if (agc_gain[0] != 6'd20) fail("manual code not held");
    reg_write(0, AgcCtrl, 32'h0003_2000);
    run_periods(30 * 1024);
    reg_read(0, AgcStatus, data);
    $display("band 0: code %0d after release", data[5:0]);
    if (int'(data[5:0]) < low_code[0]) fail("gain did not recover after manual mode");
  endtask

  // NOTCHES
  // The gain is held at code 32, where the RF model's noise is 2 LSB rms, because the automatic
  // gain would step down under the tone and slow the notch.
  task automatic test_notch();
    real           zero_re  [2];
    real           zero_im  [2];
    longint        converged[2];
    longint        start;
    bit     [31:0] data;

    for (int band = 0; band < Bands; band++) begin
      real magnitude = 0.5e6 + real'($urandom_range(11500)) * 1.0e3;
      svr_rf_band rf = rf_band(band);
      use_rf[band]  = 1'b1;
      tone_hz[band] = $urandom_range(1) == 0 ? magnitude : -magnitude;
      rf.cw_on      = 1'b1;
      rf.cw_hz      = tone_hz[band];
      rf.cw_jn_db   = 3.0;
      rf.cw_phase0  = uniform();
    end
    reset_dut();
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, AgcCtrl, 32'h0003_2001);
      reg_write(band, Notch0Ctrl, NotchOn);
      reg_write(band, Notch1Ctrl, NotchOn);
    end

    // Convergence, traced through the first notch's estimate
    start = longint'(time_q.sample);
    converged = '{default: -1};
    for (int step = 0; step < 192; step++) begin
      run_periods(250);
      for (int band = 0; band < Bands; band++) begin
        longint now = longint'(time_q.sample) - start;
        reg_read(band, Notch0Zero, data);
        if ($test$plusargs("trace"))
          $display(
              "trace %0d %0d %.1f %.4f",
              band,
              now,
              (zero_hz(
                  data
              ) - tone_hz[band]) / 1.0e3,
              zero_radius(
                  data
              )
          );
        if (converged[band] < 0 && zero_radius(data) >= 0.9) converged[band] = now;
      end
    end
    for (int band = 0; band < Bands; band++) begin
      $display("band %0d: |z| reached 0.9 at sample %0d after the enable", band, converged[band]);
      if (converged[band] < 0 || converged[band] > NotchSettle)
        fail($sformatf("band %0d: notch not converged within %0d samples", band, NotchSettle));
    end

    measure_clear();
    measure_from = longint'(time_q.sample) + 8;
    measure_to   = measure_from + 65536;
    measure_on   = 1'b1;
    zero_re      = '{0.0, 0.0};
    zero_im      = '{0.0, 0.0};
    for (int read = 0; read < 16; read++) begin
      run_periods(4096);
      for (int band = 0; band < Bands; band++) begin
        reg_read(band, Notch0Zero, data);
        zero_re[band] += signed_half(data[15:0]);
        zero_im[band] += signed_half(data[31:16]);
      end
    end
    run_periods(64);
    measure_on = 1'b0;

    for (int band = 0; band < Bands; band++) begin
      real ratio_in = tone_ratio(in_sum_re[band], in_sum_im[band], in_power[band], in_count[band]);
      real ratio_out = tone_ratio(
          out_sum_re[band], out_sum_im[band], out_power[band], out_count[band]
      );
      real estimate = $atan2(zero_im[band], zero_re[band]) * SampleRate / (2.0 * Pi);
      $display(
          "band %0d: tone %.1f kHz, J/N %.2f dB at the port, %.2f dB at the output, %.2f dB removed",
          band, tone_hz[band] / 1.0e3, ratio_in, ratio_out, ratio_in - ratio_out);
      $display("band %0d: estimate %.1f kHz, error %.1f kHz, |z| %.4f", band, estimate / 1.0e3,
               (estimate - tone_hz[band]) / 1.0e3, $sqrt(zero_re[band] ** 2 + zero_im[band] ** 2)
               / 16.0 / 16384.0);
      if (ratio_in - ratio_out < 20.0)
        fail($sformatf("band %0d: tone removed by less than 20 dB", band));
      if (absolute(estimate - tone_hz[band]) > 30.0e3)
        fail($sformatf("band %0d: estimate off", band));
    end
  endtask

  // Two equal tones 20 dB over the noise with the gain held at code 11, one rising at 250 kHz/s.
  // A notch is settled from the first read after which every read lies within the tolerance of
  // one tone with |z| of at least 0.9, and the two notches must settle on different tones.
  task automatic test_notch_two();
    localparam int Reads = 454;  // 113,500 samples
    real tone_start[2] = '{770.0e3, -420.0e3};
    real offset[Bands][2][Reads];  // from the nearer tone, Hz
    real radius[Bands][2][Reads];
    int nearest[Bands][2];

    longint start;
    bit [31:0] data;

    for (int band = 0; band < Bands; band++) begin
      svr_rf_band rf = rf_band(band);
      use_rf[band]  = 1'b1;
      tone_hz[band] = tone_start[1];
      rf.cw_on      = 1'b1;
      rf.cw_hz      = tone_start[0];
      rf.cw_rate    = 250.0e3;
      rf.cw_jn_db   = 20.0;
      rf.cw_phase0  = uniform();
      rf.cw2_on     = 1'b1;
      rf.cw2_hz     = tone_start[1];
      rf.cw2_jn_db  = 20.0;
    end
    reset_dut();
    for (int band = 0; band < Bands; band++) reg_write(band, AgcCtrl, 32'h0003_0B01);
    run_periods(64);
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, Notch0Ctrl, NotchOn);
      reg_write(band, Notch1Ctrl, NotchOn);
    end

    // Trace both zeros
    start = longint'(time_q.sample);
    measure_clear();
    measure_from = start + 48000;
    measure_to   = measure_from + 65536;
    measure_on   = 1'b1;
    for (int read = 0; read < Reads; read++) begin
      run_periods(250);
      for (int band = 0; band < Bands; band++) begin
        real now_hz[2];
        now_hz[0] = tone_start[0] +
            rf_band(band).cw_rate * real'(u_rf.smp_index[band]) / SampleRate;
        now_hz[1] = tone_start[1];
        for (int notch = 0; notch < 2; notch++) begin
          real error[2];
          reg_read(band, notch == 0 ? Notch0Zero : Notch1Zero, data);
          radius[band][notch][read] = zero_radius(data);
          for (int tone = 0; tone < 2; tone++) error[tone] = zero_hz(data) - now_hz[tone];
          nearest[band][notch] = absolute(error[1]) < absolute(error[0]) ? 1 : 0;
          offset[band][notch][read] = error[nearest[band][notch]];
          if ($test$plusargs("trace"))
            $display(
                "trace %0d %0d %0d %0d %.1f %.4f",
                band,
                notch,
                read,
                nearest[band][notch],
                offset[band][notch][read] / 1.0e3,
                radius[band][notch][read]
            );
        end
      end
    end
    run_periods(64);
    measure_on = 1'b0;

    for (int band = 0; band < Bands; band++) begin
      real ratio_in = tone_ratio(in_sum_re[band], in_sum_im[band], in_power[band], in_count[band]);
      real ratio_out = tone_ratio(
          out_sum_re[band], out_sum_im[band], out_power[band], out_count[band]
      );
      for (int notch = 0; notch < 2; notch++) begin
        int settled = 0;
        for (int read = Reads - 1; read >= 0; read--) begin
          if (radius[band][notch][read] < 0.9 || absolute(
                  offset[band][notch][read]
              ) > NotchTolerance) begin
            settled = read + 1;
            break;
          end
        end
        $display(
            "band %0d notch %0d: on the tone at %.0f kHz, settled by sample %0d, last %.1f kHz off",
            band, notch, tone_start[nearest[band][notch]] / 1.0e3, (settled + 1) * 250,
            offset[band][notch][Reads-1] / 1.0e3);
        if ((settled + 1) * 250 > NotchTwoSettle)
          fail($sformatf(
               "band %0d notch %0d: not settled within %0d samples", band, notch, NotchTwoSettle));
      end
      if (nearest[band][0] == nearest[band][1])
        fail($sformatf(
             "band %0d: both notches on the tone at %.0f kHz",
             band,
             tone_start[nearest[band][0]] / 1.0e3
             ));
      $display("band %0d: fixed tone J/N %.2f dB at the port, %.2f dB at the output", band,
               ratio_in, ratio_out);
      if (ratio_in - ratio_out < 20.0)
        fail($sformatf("band %0d: fixed tone removed by less than 20 dB", band));
    end
  endtask

  initial begin
    string test;
    int    seed;
    errors = 0;
    if (!$value$plusargs("test=%s", test)) test = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int band = 0; band < Bands; band++) begin
      svr_rf_band rf = rf_band(band);
      use_rf[band] = 1'b0;
      stimulus_defaults(band);
      rf.seed = mix64({32'(seed), 32'(band)});
    end
    check_passthrough = 1'b0;
    measure_on = 1'b0;
    clear_tallies();
    $display("test %s, seed %0d, %0d band(s)", test, seed, Bands);

    case (test)
      "regs":      test_regs();
      "retime":    test_retime();
      "slips":     test_slips();
      "dc":        test_dc();
      "blank":     test_blank();
      "quant":     test_quant();
      "quant_mean": test_quant_mean();
      "agc":       test_agc();
      "notch":     test_notch();
      "notch_two": test_notch_two();
      default:     fail($sformatf("unknown test %s", test));
    endcase

    run_periods(8);
    if (errors == 0) begin
      $display("PASS %s", test);
      $finish;
    end else begin
      $fatal(1, "FAIL %s, %0d errors", test, errors);
    end
  end

endmodule
