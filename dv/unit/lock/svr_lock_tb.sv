// Unit testbench of the lock unit against its reference model and synthetic correlations.
module svr_lock_tb #(
    parameter int unsigned Engines = 3
);

  import svr_pkg::*;
  import svr_lock_ref_pkg::*;

  localparam svr_cfg_t Cfg = '{
      Engines: Engines,
      Bands: 1,
      FftLog2Max: 13,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam int Channels = SlotsPerSample * Engines;
  localparam int Kinds = 8;
  localparam int SecSlot = 5;
  localparam int EmptySlot = 9;
  localparam int PeriodicSlot = 12;  // two copies of one 10-chip pattern, so rotations tie
  localparam int PeriodicLength = 20;
  localparam int SecLength = 25;
  localparam real Sigma = 4000.0;  // accumulator noise per rail
  localparam real TwoPi = 6.283185307179586;
  localparam longint Watchdog = 40_000_000;

  // Channel kinds, by channel number modulo Kinds
  localparam int KindEarlySide = 0;  // E1, starts with VE on the main peak
  localparam int KindLateSide = 1;  // E1, starts with VL on the main peak
  localparam int KindMainPeak = 2;  // E1 on the main peak
  localparam int KindBitSync = 3;  // L1 C/A data bits
  localparam int KindCn0Low = 4;
  localparam int KindCn0Mid = 5;
  localparam int KindCn0High = 6;
  localparam int KindOnOff = 7;  // lock detectors on and off

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  // A reset that is low from time zero has no falling edge, so it would leave every
  // asynchronously reset flop at its random start until the first clock. The reset
  // starts high and falls at 1 ns instead, ahead of the first clock edge.
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                                 lock_valid = 1'b0;
  svr_lock_in_t                         lock_in = '0;
  logic                                 lock_valid_o;
  svr_lock_out_t                        lock_out;
  logic                                 slew_valid;
  logic                                 slew_ready = 1'b1;
  svr_slew_req_t                        slew;
  logic                                 sync_valid;
  logic                                 sync_ready = 1'b1;
  svr_sync_t                            sync;
  logic          [MaxChannels-1:0][3:0] lock_status;
  svr_sec_req_t                         sec_req;
  svr_sec_rsp_t                         sec_rsp = '0;
  svr_sec_held_t                        sec_held;
  logic                                 reg_req_valid = 1'b0;
  logic                                 reg_req_ready;
  svr_reg_req_t                         reg_req = '0;
  logic                                 reg_rsp_valid;
  logic                                 reg_rsp_ready = 1'b0;
  svr_reg_rsp_t                         reg_rsp;

  svr_lock #(
      .Cfg(Cfg)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lock_valid_i   (lock_valid),
      .lock_i         (lock_in),
      .lock_valid_o   (lock_valid_o),
      .lock_o         (lock_out),
      .slew_valid_o   (slew_valid),
      .slew_ready_i   (slew_ready),
      .slew_o         (slew),
      .sync_valid_o   (sync_valid),
      .sync_ready_i   (sync_ready),
      .sync_o         (sync),
      .lock_status_o  (lock_status),
      .sec_req_o      (sec_req),
      .sec_rsp_i      (sec_rsp),
      .sec_held_o     (sec_held),
      .reg_req_valid_i(reg_req_valid),
      .reg_req_ready_o(reg_req_ready),
      .reg_req_i      (reg_req),
      .reg_rsp_valid_o(reg_rsp_valid),
      .reg_rsp_ready_i(reg_rsp_ready),
      .reg_rsp_o      (reg_rsp)
  );

  // SECONDARY CODE RAM
  // Fixed latency of two clocks, as svr_code answers.
  ref_sec_codes codes = new();
  svr_sec_req_t sec_req_q;

  always @(posedge clk) begin
    sec_req_q      <= sec_req;
    sec_rsp.chip   <= codes.chips[sec_req_q.slot][sec_req_q.comp][sec_req_q.index];
    sec_rsp.length <= SecLenW'(codes.length[sec_req_q.slot][sec_req_q.comp]);
  end

  // ERRORS
  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // RANDOM NUMBERS
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TwoPi * uniform());
  endfunction

  // CORRELATION SHAPES
  function automatic real boc_shape(real tau);
    real a = tau < 0.0 ? -tau : tau;
    if (a <= 0.5) return 1.0 - 3.0 * a;
    if (a <= 1.0) return a - 1.0;
    return 0.0;
  endfunction

  function automatic real bpsk_shape(real tau);
    real a = tau < 0.0 ? -tau : tau;
    return a < 1.0 ? 1.0 - a : 0.0;
  endfunction

  function automatic logic [AccW-1:0] to_acc(real value);
    longint v = longint'(value);
    if (v > (1 <<< (AccW - 1)) - 1) v = (1 <<< (AccW - 1)) - 1;
    if (v < -(1 <<< (AccW - 1))) v = -(1 <<< (AccW - 1));
    return AccW'(v);
  endfunction

  // CHANNEL SCENARIOS
  class tb_chan;
    int     index;
    int     kind;
    int     set;
    bit     boc;
    real    period;
    real    cn0;
    bit     on;
    bit     random_phase;
    real    err;
    real    slew_pending;
    real    theta;
    int     bit_pos;
    bit     bit_value;
    int     sec_pos;
    bit     pol;
    int     gen;
    int     dumps;  // live dumps generated since the last reseed
    int     target;
    longint next_cycle;
    // truth of the last live dump
    int     truth_bit_pos;
    int     truth_sec_pos;
    bit     truth_chip;
    // observations
    int     seen;
    int     jumps;
    int     first_jump;
    bit     first_early;
    int     jumps_after_first;
    int     sync_at;
    int     sync_jumps;
    real    cn0_sum;
    int     cn0_count;
    real    cn0_worst;
    bit     lock_pass                                            [3];
    bit     noise_only;  // no signal on any arm
    bit     noise_code_lock;
    bit     noise_phase_lock;
  endclass

  tb_chan        chans        [Channels];
  ref_lock_model model;
  int            sec_channels;
  longint        min_interval;
  int            scale = 1;
  bit            debug = 0;
  int unsigned   run_seed = 1;

  function automatic void restart(tb_chan ch);
    ch.dumps = 0;
    ch.seen = 0;
    ch.slew_pending = 0.0;
    // a Costas loop settles at either half cycle
    ch.theta = ($urandom_range(1) != 0 ? TwoPi / 2.0 : 0.0) + 0.6 * (uniform() - 0.5);
    ch.on = 1;
    ch.random_phase = 0;
    ch.err = 0.0;
    ch.bit_pos = $urandom_range(19);
    ch.bit_value = $urandom_range(1) != 0;
    ch.sec_pos = $urandom_range(SecLength - 1);
    ch.pol = $urandom_range(1) != 0;
    ch.jumps = 0;
    ch.first_jump = -1;
    ch.jumps_after_first = 0;
    ch.sync_at = -1;
    ch.sync_jumps = 0;
    ch.cn0_sum = 0.0;
    ch.cn0_count = 0;
    ch.cn0_worst = 0.0;
    ch.lock_pass = '{default: 1'b1};
    ch.noise_code_lock = 0;
    ch.noise_phase_lock = 0;
    unique case (ch.kind)
      KindEarlySide: ch.err = -0.5;
      KindLateSide:  ch.err = 0.5;
      default:       ch.err = 0.0;
    endcase
  endfunction

  function automatic void setup_channel(int c);
    tb_chan ch = new();
    ch.index = c;
    ch.kind = c % Kinds;
    ch.gen = 0;
    ch.next_cycle = 0;
    unique case (ch.kind)
      KindEarlySide, KindLateSide, KindMainPeak: begin
        ch.set = 0;
        ch.boc = 1;
        ch.period = 0.004;
        ch.cn0 = 40.0;
        ch.target = 150 * scale;
      end
      KindBitSync: begin
        ch.set = 1;
        ch.boc = 0;
        ch.period = 0.001;
        ch.cn0 = ((c / Kinds) + run_seed) % 2 != 0 ? 35.0 : 40.0;
        ch.target = 1200;
      end
      KindCn0Low, KindCn0Mid, KindCn0High: begin
        ch.set = 2;
        ch.boc = 0;
        ch.period = 0.001;
        ch.cn0 = 35.0 + 5.0 * (ch.kind - KindCn0Low);
        ch.target = 2000;
      end
      default: begin
        ch.set = 3;
        ch.boc = 0;
        ch.period = 0.001;
        ch.cn0 = 40.0;
        ch.target = 600;
      end
    endcase
    restart(ch);
    chans[c] = ch;
  endfunction

  // One live dump of a channel, with its truth kept for the checks
  function automatic svr_lock_in_t make_dump(tb_chan ch);
    svr_lock_in_t entry = '0;
    real          offsets    [NumArms];
    real          amplitude;
    real          sign;
    real          theta;
    offsets[ArmVe] = 0.5;
    offsets[ArmE]  = 0.1;
    offsets[ArmP]  = 0.0;
    offsets[ArmL]  = -0.1;
    offsets[ArmVl] = -0.5;
    offsets[ArmDp] = 0.0;
    offsets[ArmN]  = 0.0;

    // The lock phases of the on-off channel
    if (ch.kind == KindOnOff) begin
      ch.random_phase = ch.dumps >= 200 && ch.dumps < 400;
      ch.on = ch.dumps < 400;
    end

    amplitude = ch.on && !ch.noise_only ? $sqrt(2.0 * (10.0 ** (ch.cn0 / 10.0)) * ch.period) * Sigma : 0.0;
    theta = ch.random_phase ? TwoPi * uniform() : ch.theta;
    sign = 1.0;
    ch.truth_bit_pos = ch.bit_pos;
    ch.truth_sec_pos = ch.sec_pos;
    if (ch.kind == KindBitSync && ch.bit_value) sign = -1.0;
    if (ch.set == 0 && (codes.chips[SecSlot][0][ch.sec_pos] ^ ch.pol)) sign = -sign;
    ch.truth_chip = (sign < 0.0) ^ ($cos(theta) < 0.0);

    entry.channel = ChannelW'(ch.index);
    entry.gen = GenW'(ch.gen);
    entry.live = 1'b1;
    entry.sample = SampleW'(cycle / 3);
    for (int arm = 0; arm < NumArms; arm++) begin
      real shape = ch.boc ? boc_shape(ch.err + offsets[arm]) : bpsk_shape(ch.err + offsets[arm]);
      real a = arm == int'(ArmN) ? 0.0 : amplitude * shape * sign;
      entry.acc[2*arm]   = to_acc(a * $cos(theta) + Sigma * gauss());
      entry.acc[2*arm+1] = to_acc(a * $sin(theta) + Sigma * gauss());
    end

    // The next dump
    ch.dumps++;
    ch.bit_pos++;
    if (ch.bit_pos == 20) begin
      ch.bit_pos   = 0;
      ch.bit_value = $urandom_range(1) != 0;
    end
    ch.sec_pos = (ch.sec_pos + 1) % SecLength;
    if (ch.boc && ch.err > -0.25 && ch.err < 0.25) begin
      ch.err = 0.02 * gauss();
    end

    // A slew received before this dump takes effect after it
    ch.err += ch.slew_pending;
    ch.slew_pending = 0.0;
    return entry;
  endfunction

  // REGISTER ACCESS
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    reg_req_valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= addr;
    reg_req.wdata <= wdata;
    reg_req.strb  <= strb;
    do @(posedge clk); while (!reg_req_ready);
    reg_req_valid <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    reg_rsp_ready <= 1'b1;
    do @(posedge clk); while (!reg_rsp_valid);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_rsp_ready <= 1'b0;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, 4'hF, rdata, error);
    if (error) fail($sformatf("write of 0x%05x answered SLVERR", addr));
  endtask

  task automatic reg_expect(input logic [19:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b0, addr, '0, 4'hF, rdata, error);
    checks++;
    if (error) fail($sformatf("read of 0x%05x answered SLVERR", addr));
    else if (rdata !== expected)
      fail($sformatf("read of 0x%05x gave 0x%08x, expected 0x%08x", addr, rdata, expected));
  endtask

  task automatic reg_expect_error(input bit write, input logic [19:0] addr);
    logic [31:0] rdata;
    bit error;
    reg_access(write, addr, 32'hFFFF_FFFF, 4'hF, rdata, error);
    checks++;
    if (!error) fail($sformatf("%s of 0x%05x was not refused", write ? "write" : "read", addr));
  endtask

  // SETTINGS
  localparam logic [31:0] SetMask[8] = '{
      32'h0000_0031,
      32'h0F0F_FFFF,
      32'h000F_FFFF,
      32'h000F_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h00FF_3F3F,
      32'h00FF_013F
  };
  localparam logic [31:0] SetReset[8] = '{
      32'h0000_0000,
      32'h0201_0810,
      32'h0005_4DA0,
      32'h0006_2030,
      32'h0000_0120,
      32'h0000_1E00,
      32'h0040_0306,
      32'h0014_0000
  };
  logic [31:0] set_words[4][8];

  task automatic reg_write_ignored(input logic [19:0] addr);
    logic [31:0] held;
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b0, addr, '0, 4'hF, held, error);
    reg_access(1'b1, addr, ~held, 4'hF, rdata, error);
    checks++;
    if (error) fail($sformatf("write to read-only 0x%05x answered SLVERR", addr));
    reg_expect(addr, held);
  endtask

  function automatic logic [19:0] set_addr(int set, int word);
    return 20'h0_4800 + 20'(64 * set + 4 * word);
  endfunction

  function automatic logic [19:0] chan_addr(int channel, int offset);
    return 20'h0_8000 + 20'(256 * channel + offset);
  endfunction

  task automatic program_set(int set, logic [31:0] words[8]);
    for (int w = 0; w < 8; w++) begin
      reg_write(set_addr(set, w), words[w]);
      set_words[set][w] = words[w] & SetMask[w];
    end
    model.sets[set] = decode_set(set_words[set]);
  endtask

  task automatic register_checks();
    logic [31:0] rdata;
    bit          error;
    for (int s = 0; s < 4; s++) begin
      for (int w = 0; w < 8; w++) begin
        reg_expect(set_addr(s, w), SetReset[w]);
        set_words[s][w] = SetReset[w];
      end
    end
    // byte strobes and field masks
    for (int trial = 0; trial < 40; trial++) begin
      int          s = $urandom_range(3);
      int          w = $urandom_range(7);
      logic [31:0] data = $urandom;
      logic [ 3:0] strb = 4'($urandom);
      logic [31:0] lanes;
      for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{strb[b]}};
      reg_access(1'b1, set_addr(s, w), data, strb, rdata, error);
      if (error) fail("settings write refused");
      set_words[s][w] = (set_words[s][w] & ~(lanes & SetMask[w])) | (data & lanes & SetMask[w]);
      reg_expect(set_addr(s, w), set_words[s][w]);
    end
    // refused accesses
    reg_expect_error(1'b0, 20'h0_4820);
    reg_expect_error(1'b1, 20'h0_483C);
    reg_expect_error(1'b0, 20'h0_4900);
    reg_expect_error(1'b0, 20'h0_4802);
    reg_expect_error(1'b0, 20'h0_4F08);
    reg_expect_error(1'b0, chan_addr(0, 'hD0));
    reg_expect_error(1'b0, chan_addr(Channels - 1, 'hFC));
    reg_expect_error(1'b0, 20'h0_4000);
    // writes to read-only registers are answered OKAY and ignored
    reg_write_ignored(20'h0_4F00);
    reg_write_ignored(20'h0_4F04);
    for (int w = 0; w < 4; w++) reg_write_ignored(chan_addr(Channels - 1, 'hC0 + 4 * w));
    // status and channel state before any reseed
    reg_expect(20'h0_4F00, '0);
    reg_expect(20'h0_4F04, '0);
    for (int c = 0; c < Channels; c++) begin
      for (int w = 0; w < 4; w++) reg_expect(chan_addr(c, 'hC0 + 4 * w), '0);
    end
  endtask

  task automatic program_test_sets();
    logic [31:0] words[8];
    // 0: E1-C, 4 ms, bump-jumping and secondary sync, blocks of 5
    words = '{
        32'h0000_0021,
        32'h0201_0810,
        32'h0004_4D80,
        32'h0006_2028,
        32'h0000_0508,
        32'd6139,
        32'h0040_0306,
        32'h0014_0000 | SecSlot
    };
    program_set(0, words);
    // 1: L1 C/A, 1 ms, bit sync, blocks of 20, two stray transitions per bin allowed
    words = '{
        32'h0000_0010,
        32'h0201_0810,
        32'h0004_4D80,
        32'h0006_2028,
        32'h0000_1408,
        32'd7680,
        32'h0040_0206,
        32'h0014_0000
    };
    program_set(1, words);
    // 2: C/N0, 1 ms, slow power filter, secondary mode on an empty slot
    words = '{
        32'h0000_0020,
        32'h0201_0810,
        32'h0004_4D80,
        32'h0008_2028,
        32'h0000_0008,
        32'd7680,
        32'h0040_0306,
        32'h0014_0000 | EmptySlot
    };
    program_set(2, words);
    // 3: fast detectors, bump-jumping on a BPSK signal, secondary mode on a
    // periodic code whose rotations tie
    words = '{
        32'h0000_0021,
        32'h0201_0810,
        32'h0005_4D80,
        32'h0004_2028,
        32'h0000_0010,
        32'd7680,
        32'h0040_0306,
        32'h0008_0000 | PeriodicSlot
    };
    program_set(3, words);
  endtask

  // EXPECTED TRAFFIC
  typedef struct {
    longint        due;
    svr_lock_out_t out;
    logic [3:0]    status;
    bit            live;
    int            gen;
  } expected_t;

  expected_t            expected         [$];
  svr_slew_req_t        slews            [$];
  svr_sync_t            syncs            [$];
  bit                   search_known = 0;
  int                   search_channel;
  logic          [31:0] search_report;
  int                   entries = 0;
  int                   live_entries = 0;

  // The model sees every entry the DUT takes
  always @(posedge clk) begin
    if (rst_n && lock_valid) begin
      ref_result_t r;
      expected_t   e;
      bit          live;
      live = !lock_in.reseed && model.channels[lock_in.channel].active && lock_in.live;
      if (lock_in.reseed && search_known && search_channel == int'(lock_in.channel)) begin
        search_known = 0;
      end
      r = model.process(lock_in);
      e.due = cycle + longint'(LockLatency);
      e.out = r.out;
      e.status = model.channels[lock_in.channel].status;
      e.live = live;
      e.gen = int'(lock_in.gen);
      expected.push_back(e);
      if (r.slew_valid) slews.push_back(r.slew);
      if (r.sync_valid) syncs.push_back(r.sync);
      if (r.search_valid) begin
        search_known   = 1;
        search_channel = int'(lock_in.channel);
        search_report  = r.search_report;
      end
      entries++;
      if (live) live_entries++;
    end
  end

  // RESULTS
  always @(posedge clk) begin
    if (!rst_n) begin
      if (lock_valid_o || slew_valid || sync_valid) fail("output valid during reset");
    end else begin
      if (expected.size() > 0 && expected[0].due < cycle) begin
        fail($sformatf("result for channel %0d missing", expected[0].out.channel));
        void'(expected.pop_front());
      end
      if (lock_valid_o) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          fail("result without an entry 16 clocks before");
        end else begin
          automatic expected_t e = expected.pop_front();
          checks++;
          if (lock_out !== e.out) begin
            fail($sformatf("channel %0d result %p, expected %p", e.out.channel, lock_out, e.out));
          end
          if (lock_status[e.out.channel] !== e.status) begin
            fail($sformatf(
                 "channel %0d status %b, expected %b",
                 e.out.channel,
                 lock_status[e.out.channel],
                 e.status
                 ));
          end
          if (e.live && e.gen == chans[int'(e.out.channel)].gen)
            observe(chans[int'(e.out.channel)], lock_out);
        end
      end
      if (slew_valid && slew_ready) begin
        checks++;
        if (slews.size() == 0) begin
          fail("unexpected slew");
        end else begin
          automatic svr_slew_req_t s = slews.pop_front();
          if (slew !== s) fail($sformatf("slew %p, expected %p", slew, s));
          chans[int'(slew.channel)].slew_pending += real'($signed(slew.slew)) / 4294967296.0;
        end
      end
      if (sync_valid && sync_ready) begin
        checks++;
        if (syncs.size() == 0) begin
          fail("unexpected sync");
        end else begin
          automatic svr_sync_t s = syncs.pop_front();
          if (sync !== s) fail($sformatf("sync %p, expected %p", sync, s));
        end
      end
    end
  end

  // Random backpressure on the two queues toward svr_ctx
  always @(posedge clk) begin
    slew_ready <= $urandom_range(3) != 0;
    sync_ready <= $urandom_range(3) != 0;
  end

  // BEHAVIOUR AGAINST THE SYNTHETIC SIGNAL
  function automatic void observe(tb_chan ch, svr_lock_out_t out);
    int n = ch.seen;
    ch.seen++;
    if (ch.noise_only) begin
      if (out.code_lock) ch.noise_code_lock = 1;
      if (out.phase_lock) ch.noise_phase_lock = 1;
      return;
    end
    if (out.jumped) begin
      if (debug)
        $display("cycle %0d channel %0d jump at dump %0d, err %f", cycle, ch.index, n, ch.err);
      ch.jumps++;
      if (ch.first_jump < 0) begin
        ch.first_jump  = n;
        ch.first_early = slew_direction_early(ch);
      end else begin
        ch.jumps_after_first++;
      end
    end
    if (out.bit_sync && ch.sync_at < 0 && debug) begin
      $display("cycle %0d channel %0d sync at dump %0d, err %f, index %0d", cycle, ch.index, n,
               ch.err, out.epoch_index);
    end
    if (out.bit_sync && ch.sync_at < 0) begin
      ch.sync_at = n;
      ch.sync_jumps = ch.jumps;
    end
    unique case (ch.kind)
      KindEarlySide, KindLateSide, KindMainPeak: begin
        if (out.sec_sync && ch.jumps == ch.sync_jumps) begin
          checks++;
          if (out.epoch_index != 8'(ch.truth_sec_pos) || out.sec_chip != ch.truth_chip) begin
            fail($sformatf(
                 "channel %0d secondary position %0d chip %0d, true %0d chip %0d",
                 ch.index,
                 out.epoch_index,
                 out.sec_chip,
                 ch.truth_sec_pos,
                 ch.truth_chip
                 ));
          end
        end
      end
      KindBitSync: begin
        if (out.bit_sync) begin
          checks++;
          if (out.epoch_index != 8'(ch.truth_bit_pos)) begin
            fail($sformatf(
                 "channel %0d bit position %0d, true %0d",
                 ch.index,
                 out.epoch_index,
                 ch.truth_bit_pos
                 ));
          end
        end
      end
      KindCn0Low, KindCn0Mid, KindCn0High: begin
        if (n >= ch.target - 256) begin
          real db = real'(out.cn0) / 256.0;
          real miss = db > ch.cn0 ? db - ch.cn0 : ch.cn0 - db;
          ch.cn0_sum += db;
          ch.cn0_count++;
          if (miss > ch.cn0_worst) ch.cn0_worst = miss;
        end
      end
      KindOnOff: begin
        if (n >= 150 && n < 200 && !(out.phase_lock && out.code_lock)) ch.lock_pass[0] = 0;
        if (n >= 350 && n < 400 && !(!out.phase_lock && out.code_lock)) ch.lock_pass[1] = 0;
        if (n >= 550 && n < 600 && (out.phase_lock || out.code_lock)) ch.lock_pass[2] = 0;
      end
      default: ;
    endcase
  endfunction

  // The slew toward VE is positive
  function automatic bit slew_direction_early(tb_chan ch);
    return ch.kind == KindEarlySide;
  endfunction

  // DRIVER
  task automatic send(svr_lock_in_t entry);
    lock_valid <= 1'b1;
    lock_in    <= entry;
    @(posedge clk);
    lock_valid <= 1'b0;
    repeat ($urandom_range(7, 11)) @(posedge clk);
  endtask

  // SECONDARY SLOTS HELD
  // A channel holds the slot of its set from a reseed into secondary mode
  // until its next reseed. The mask is checked after every reseed, which is
  // at least seven clocks before the next entry.
  bit held[MaxChannels];
  int held_slot[MaxChannels];
  int held_checks = 0;

  function automatic void check_held();
    svr_sec_held_t want = '0;
    for (int c = 0; c < Channels; c++) if (held[c]) want[held_slot[c]] = 1'b1;
    held_checks++;
    if (sec_held !== want) fail($sformatf("held secondary slots %h, expected %h", sec_held, want));
  endfunction

  task automatic reseed(tb_chan ch, bit stop);
    svr_lock_in_t entry = '0;
    ch.gen = (ch.gen + 1) % 256;
    entry.reseed = 1'b1;
    entry.channel = ChannelW'(ch.index);
    entry.gen = GenW'(ch.gen);
    entry.lock_set = 2'(ch.set);
    entry.stop = stop;
    held[ch.index] = !stop && model.sets[ch.set].sync_mode == 2;
    held_slot[ch.index] = model.sets[ch.set].sec_slot;
    send(entry);
    check_held();
    restart(ch);
    ch.next_cycle = cycle + min_interval;
  endtask

  // A dump of the channel's previous generation, still held when the
  // reseed passed
  task automatic stale_dump(tb_chan ch);
    svr_lock_in_t entry = make_dump(ch);
    entry.gen  = GenW'((ch.gen + 255) % 256);
    entry.live = 1'b0;
    ch.dumps   = 0;
    send(entry);
  endtask

  // Runs every channel to its target, with optional reseeds in mid-stream
  task automatic run_traffic(bit mid_reseeds, longint stop_at);
    int reseed_at  [Channels];
    bit right_after[Channels];  // the reseed follows a dump as at a commit epoch
    bit done;
    foreach (reseed_at[c]) begin
      reseed_at[c]   = mid_reseeds && $urandom_range(1) != 0 ? $urandom_range(10, 60) : -1;
      right_after[c] = $urandom_range(1) != 0;
      // Around the dump whose search passes: either the reseed lands while
      // that search runs, or it finds the result waiting
      if (mid_reseeds && chans[c].kind == KindMainPeak) begin
        right_after[c] = ((c / Kinds) + run_seed) % 2 != 0;
        reseed_at[c]   = right_after[c] ? SecLength - 1 : SecLength;
      end
    end
    forever begin
      int pick = -1;
      int eligible = 0;
      done = 1;
      if (stop_at > 0 && cycle >= stop_at) break;
      for (int c = 0; c < Channels; c++) begin
        if (chans[c].dumps < chans[c].target || reseed_at[c] >= 0) begin
          done = 0;
          if (chans[c].next_cycle <= cycle) begin
            eligible++;
            if ($urandom_range(eligible - 1) == 0) pick = c;
          end
        end
      end
      if (done) break;
      if (pick < 0) begin
        @(posedge clk);
        continue;
      end
      if (reseed_at[pick] >= 0 && chans[pick].dumps >= reseed_at[pick]) begin
        tb_chan ch = chans[pick];
        reseed_at[pick] = -1;
        if (right_after[pick]) send(make_dump(ch));
        if ($urandom_range(3) == 0) begin
          // stop, a stale dump, then a new start
          reseed(ch, 1'b1);
          stale_dump(ch);
          reseed(ch, 1'b0);
        end else if ($urandom_range(2) == 0) begin
          // a live dump at the entry gap behind its reseed
          reseed(ch, 1'b0);
          send(make_dump(ch));
          ch.next_cycle = cycle + min_interval;
        end else begin
          reseed(ch, 1'b0);
          stale_dump(ch);
        end
        continue;
      end
      send(make_dump(chans[pick]));
      chans[pick].next_cycle = cycle + min_interval;
    end
  endtask

  task automatic drain();
    repeat (int'(3 * min_interval + 200)) @(posedge clk);
    if (expected.size() != 0) fail("results still outstanding after the drain");
    if (slews.size() != 0) fail("slews still outstanding after the drain");
    if (syncs.size() != 0) fail("syncs still outstanding after the drain");
  endtask

  task automatic compare_registers();
    for (int c = 0; c < Channels; c++) begin
      for (int w = 0; w < 4; w++) begin
        reg_expect(chan_addr(c, 'hC0 + 4 * w),
                   model.channels[c].reported ? model.channels[c].report[w] : '0);
      end
    end
    reg_expect(20'h0_4F00, '0);
    if (search_known) reg_expect(20'h0_4F04, search_report);
  endtask

  // EDGE CASES
  // Crafted dumps drive the detectors onto their exact thresholds: the
  // very-early power equals the prompt power, and the filters settle on
  // fd = 0 and fp = fn, where a set flag must hold.
  task automatic edge_test();
    logic         [31:0] words [8];
    tb_chan              ch;
    svr_lock_in_t        entry;
    ch = chans[0];
    words = '{
        32'h0000_0001,
        32'h0002_0410,
        32'h0002_0000,
        32'h0002_1010,
        32'h0000_0001,
        32'd7680,
        32'h0040_0306,
        32'h0014_0000
    };
    program_set(3, words);
    ch.set = 3;
    reseed(ch, 1'b0);
    repeat (int'(min_interval)) @(posedge clk);
    for (int n = 0; n < 160; n++) begin
      entry = '0;
      entry.channel = ChannelW'(ch.index);
      entry.gen = GenW'(ch.gen);
      entry.live = 1'b1;
      if (n < 40) begin
        entry.acc[2*ArmP]  = AccW'(3000);
        entry.acc[2*ArmN]  = AccW'(2000);
        entry.acc[2*ArmVe] = AccW'(1000);
        entry.acc[2*ArmVl] = AccW'(-500);
      end else begin
        entry.acc[2*ArmP]    = AccW'(-1000);
        entry.acc[2*ArmP+1]  = AccW'(1000);
        entry.acc[2*ArmN]    = AccW'(1000);
        entry.acc[2*ArmN+1]  = AccW'(-1000);
        entry.acc[2*ArmVe]   = AccW'(1000);
        entry.acc[2*ArmVe+1] = AccW'(1000);
      end
      send(entry);
      repeat (int'(min_interval)) @(posedge clk);
    end
    drain();
    ch.set = 0;
    verdict(
        model.channels[0].fd == 0 && model.channels[0].fp == model.channels[0].fn &&
                model.channels[0].pl && model.channels[0].cl && model.channels[0].jumps == 0,
        $sformatf(
        "edge case: fd %0d, fp - fn %0d, locks %0d %0d, jumps %0d",
        model.channels[0].fd,
        model.channels[0].fp - model.channels[0].fn,
        model.channels[0].pl,
        model.channels[0].cl,
        model.channels[0].jumps
        ));
  endtask

  // RULES BETWEEN THE UNITS
  // A dump that svr_loop calls stale is quiet even in the channel's own
  // generation, and its jump is never issued. The sync mode and secondary
  // code stay those of the reseed when the set changes under the channel.
  task automatic rule_test();
    logic         [31:0] words         [8];
    tb_chan              ch;
    svr_lock_in_t        entry;
    int                  slews_before;
    logic         [31:0] report_before;
    logic         [31:0] report_after;
    bit                  error;
    ch = chans[0];
    words = '{
        32'h0000_0011,
        32'h0002_0110,
        32'h0004_4D80,
        32'h0006_2028,
        32'h0000_0408,
        32'd7680,
        32'h0040_0001,
        32'h0014_0000 | PeriodicSlot
    };
    program_set(3, words);
    ch.set = 3;
    reseed(ch, 1'b0);

    // the very-early arm far above the prompt: a live dump jumps at once
    entry = '0;
    entry.channel = ChannelW'(ch.index);
    entry.gen = GenW'(ch.gen);
    entry.acc[2*ArmP] = AccW'(1000);
    entry.acc[2*ArmVe] = AccW'(4000);
    slews_before = model.channels[0].jumps;
    entry.live = 1'b0;
    send(entry);
    entry.live = 1'b1;
    send(entry);
    repeat (int'(LockLatency) + 8) @(posedge clk);
    verdict(model.channels[0].jumps == slews_before + 1, $sformatf(
            "stale dump in the own generation: %0d jumps for one live and one stale dump",
            model.channels[0].jumps - slews_before
            ));

    // bit sync on the first transition, then the set moves to secondary sync
    for (int n = 0; n < 30; n++) begin
      entry = '0;
      entry.channel = ChannelW'(ch.index);
      entry.gen = GenW'(ch.gen);
      entry.live = 1'b1;
      entry.acc[2*ArmP] = (n % 3 == 0) ? AccW'(-2000) : AccW'(2000);
      entry.acc[2*ArmN] = AccW'(300);
      send(entry);
      if (n == 10) begin
        repeat (int'(LockLatency) + 4) @(posedge clk);
        words[0] = 32'h0000_0020;
        words[7] = 32'h0014_0000 | SecSlot;
        reg_write(set_addr(3, 0), words[0]);
        reg_write(set_addr(3, 7), words[7]);
        set_words[3][0] = words[0] & SetMask[0];
        set_words[3][7] = words[7] & SetMask[7];
        model.sets[3]   = decode_set(set_words[3]);
      end
    end
    drain();
    ch.set = 0;
    verdict(model.channels[0].synced && model.channels[0].mode == 1, $sformatf(
            "set changed under a channel: synced %0d in mode %0d",
            model.channels[0].synced,
            model.channels[0].mode
            ));

    // reseed while the search runs, then a live dump at the entry gap
    reseed(ch, 1'b0);
    for (int n = 0; n < SecLength - 1; n++) begin
      send(make_dump(ch));
      repeat (int'(min_interval)) @(posedge clk);
    end
    reg_access(1'b0, 20'h0_4F04, '0, 4'hF, report_before, error);
    send(make_dump(ch));
    reseed(ch, 1'b0);
    send(make_dump(ch));
    repeat (int'(min_interval)) @(posedge clk);
    reg_access(1'b0, 20'h0_4F04, '0, 4'hF, report_after, error);
    checks++;
    if (error) fail("LOCK_SEARCH read after a discarded search");
    verdict(
        report_after == report_before, $sformatf(
        "reseed during a search: LOCK_SEARCH %h before and %h after", report_before, report_after));
    drain();
  endtask

  // HYSTERESIS AT THE ENTRY GAP
  // The lock flags of a dump are read back from the detector word by the
  // channel's next dump, which may come 8 clocks later. With both shifts at
  // 0 the filters equal the last dump, and a dump between the on and off
  // thresholds keeps the flags of the dump before it.
  localparam int HysteresisDumps = 300;

  task automatic hysteresis_test();
    logic         [31:0] words          [8];
    tb_chan              ch;
    svr_lock_in_t        entry;
    int                  kept_set = 0;
    int                  kept_clear = 0;
    int                  level;
    ch = chans[0];
    words = '{
        32'h0000_0000,
        32'h0201_0810,
        32'h0000_40C0,
        32'h0000_1030,
        32'h0000_0001,
        32'd7680,
        32'h0040_0306,
        32'h0014_0000
    };
    program_set(3, words);
    ch.set = 3;
    reseed(ch, 1'b0);
    for (int n = 0; n < HysteresisDumps; n++) begin
      level = $urandom_range(2);
      entry = '0;
      entry.channel = ChannelW'(ch.index);
      entry.gen = GenW'(ch.gen);
      entry.live = 1'b1;
      unique case (level)
        0: begin
          entry.acc[2*ArmP] = AccW'(2000);
          entry.acc[2*ArmN] = AccW'(500);
        end
        1: begin
          entry.acc[2*ArmP]   = AccW'(2000);
          entry.acc[2*ArmP+1] = AccW'(1000);
          entry.acc[2*ArmN]   = AccW'(1581);
          if (model.channels[0].pl && model.channels[0].cl) kept_set++;
          if (!model.channels[0].pl && !model.channels[0].cl) kept_clear++;
        end
        default: begin
          entry.acc[2*ArmP]   = AccW'(1000);
          entry.acc[2*ArmP+1] = AccW'(1000);
          entry.acc[2*ArmN]   = AccW'(2000);
        end
      endcase
      send(entry);
    end
    drain();
    ch.set = 0;
    verdict(kept_set > 10 && kept_clear > 10, $sformatf(
            "hysteresis at the entry gap: %0d dumps between the thresholds with the flags set, %0d with them clear",
            kept_set,
            kept_clear
            ));
  endtask

  // NOISE AT THE RESET SETTINGS
  // Every channel is started again and again on pure noise in a set at its
  // reset values, and each start runs 100 live dumps. A Monte Carlo of the
  // specified rules declares a lock in about one start in 6,000. Up to two
  // declarations are allowed, against about 150 starts with code lock for
  // filters seeded by their first dump.
  localparam int NoiseStarts = 600;
  localparam int NoiseDumps = 100;
  localparam int NoiseLocksAllowed = 2;

  task automatic noise_test();
    int runs = (NoiseStarts + Channels - 1) / Channels;
    int code_locks = 0;
    int phase_locks = 0;
    int saved_set[Channels];
    logic [31:0] words[8];
    for (int w = 0; w < 8; w++) words[w] = SetReset[w];
    program_set(3, words);
    for (int c = 0; c < Channels; c++) begin
      saved_set[c] = chans[c].set;
      chans[c].set = 3;
      chans[c].noise_only = 1;
    end

    for (int run = 0; run < runs; run++) begin
      for (int c = 0; c < Channels; c++) reseed(chans[c], 1'b0);
      for (int n = 0; n < NoiseDumps; n++) begin
        for (int c = 0; c < Channels; c++) send(make_dump(chans[c]));
      end
      repeat (int'(LockLatency) + 4) @(posedge clk);
      for (int c = 0; c < Channels; c++) begin
        code_locks += chans[c].noise_code_lock;
        phase_locks += chans[c].noise_phase_lock;
      end
    end
    verdict(code_locks + phase_locks <= NoiseLocksAllowed, $sformatf(
            "noise at the reset settings: %0d code and %0d phase lock declarations in %0d starts of %0d dumps",
            code_locks, phase_locks, runs * Channels, NoiseDumps));

    for (int c = 0; c < Channels; c++) begin
      chans[c].set = saved_set[c];
      chans[c].noise_only = 0;
    end
    program_test_sets();
    start_all();
  endtask

  // VERDICTS
  int behaviour_failures = 0;

  function automatic void verdict(bit pass, string message);
    $display("%s %s", pass ? "pass:" : "FAIL:", message);
    if (!pass) behaviour_failures++;
  endfunction

  task automatic report_behaviour();
    for (int c = 0; c < Channels; c++) begin
      tb_chan ch = chans[c];
      unique case (ch.kind)
        KindEarlySide, KindLateSide: begin
          verdict(ch.first_jump >= 0 && ch.first_jump < 25 && ch.jumps == 1, $sformatf(
                  "channel %0d side peak %s: first jump after %0d dumps, %0d jumps",
                  c,
                  ch.kind == KindEarlySide ? "early" : "late",
                  ch.first_jump + 1,
                  ch.jumps
                  ));
          verdict(ch.sync_at >= 0 && ch.sync_at < 60, $sformatf(
                  "channel %0d secondary sync at dump %0d", c, ch.sync_at + 1));
        end
        KindMainPeak: begin
          verdict(ch.jumps == 0, $sformatf(
                  "channel %0d main peak: %0d jumps in %0d dumps", c, ch.jumps, ch.seen));
          verdict(ch.sync_at >= 0 && ch.sync_at < 30, $sformatf(
                  "channel %0d secondary sync at dump %0d", c, ch.sync_at + 1));
        end
        KindBitSync: begin
          if (debug)
            $display(
                "channel %0d bins %p total %0d",
                c,
                model.channels[c].counts,
                model.channels[c].total
            );
          verdict(ch.sync_at >= 0, $sformatf(
                  "channel %0d bit sync at %.0f dB-Hz at dump %0d of %0d",
                  c,
                  ch.cn0,
                  ch.sync_at + 1,
                  ch.seen
                  ));
        end
        KindCn0Low, KindCn0Mid, KindCn0High: begin
          real mean = ch.cn0_count > 0 ? ch.cn0_sum / ch.cn0_count : 0.0;
          real miss = mean > ch.cn0 ? mean - ch.cn0 : ch.cn0 - mean;
          // The filtered estimate has a spread of about 0.25 dB at 35 dB-Hz, so a
          // single estimate passes 1 dB in about one channel in a hundred.
          // Single estimates are held to 1.5 dB and the mean to 1 dB.
          verdict(ch.cn0_count > 0 && miss <= 1.0 && ch.cn0_worst <= 1.5, $sformatf(
                  "channel %0d C/N0 %.1f dB-Hz: mean %.2f, worst single %.2f dB off",
                  c,
                  ch.cn0,
                  mean,
                  ch.cn0_worst
                  ));
        end
        KindOnOff: begin
          verdict(ch.lock_pass[0] && ch.lock_pass[1] && ch.lock_pass[2], $sformatf(
                  "channel %0d locks: both on %0d, phase off %0d, both off %0d",
                  c,
                  ch.lock_pass[0],
                  ch.lock_pass[1],
                  ch.lock_pass[2]
                  ));
        end
        default: ;
      endcase
    end
  endtask

  // SEQUENCE
  task automatic reset_dut(int clocks);
    rst_n <= 1'b0;
    repeat (clocks) begin
      @(posedge clk);
      if (reg_req_ready) fail("register port ready during reset");
    end
    rst_n <= 1'b1;
  endtask

  task automatic start_all();
    for (int c = 0; c < Channels; c++) reseed(chans[c], 1'b0);
  endtask

  initial begin
    logic [31:0] rdata;
    bit          error;
    void'($value$plusargs("seed=%d", run_seed));
    void'($value$plusargs("scale=%d", scale));
    debug = $test$plusargs("debug");
    void'($urandom(run_seed));

    // secondary codes: a random 25-chip code, an empty slot, others random
    for (int s = 0; s < CodeSlots; s++) begin
      for (int comp = 0; comp < 2; comp++) begin
        codes.length[s][comp] = $urandom_range(2, SecChipsMax);
        for (int k = 0; k < SecChipsMax; k++) codes.chips[s][comp][k] = $urandom_range(1) != 0;
      end
    end
    codes.length[SecSlot][0] = SecLength;
    codes.length[EmptySlot][0] = 0;
    codes.length[PeriodicSlot][0] = PeriodicLength;
    for (int k = 0; k < PeriodicLength; k++) begin
      codes.chips[PeriodicSlot][0][k] = (k % 10) inside {1, 4, 8};
    end

    model = new(Channels, codes);
    sec_channels = 0;
    for (int c = 0; c < Channels; c++) begin
      setup_channel(c);
      if (chans[c].set == 0 || chans[c].set == 3) sec_channels++;
    end
    // Every channel in secondary mode may queue a search behind all others
    // before its next dump, which the unit requires to have finished. A
    // search of 25 chips holds the engine for at most 78 clocks, and the
    // 300 spare clocks also cover one discarded search ahead of the queue.
    min_interval = 80 * sec_channels + 300;

    // reset, then a read in the first clock after it
    reset_dut(6);
    reg_access(1'b0, set_addr(0, 1), '0, 4'hF, rdata, error);
    checks++;
    if (error || rdata != SetReset[1]) fail("first access after reset");
    register_checks();
    for (int s = 0; s < 4; s++) model.sets[s] = decode_set(set_words[s]);
    program_test_sets();

    // main run with reseeds in mid-stream
    $display("main run: %0d channels, %0d clocks between dumps of one channel", Channels,
             min_interval);
    start_all();
    run_traffic(1'b1, 0);
    drain();
    compare_registers();
    report_behaviour();
    edge_test();
    rule_test();
    hysteresis_test();
    compare_registers();
    noise_test();
    drain();

    // reset in mid-traffic, then a second run from scratch
    $display("reset in mid-traffic");
    for (int c = 0; c < Channels; c++) chans[c].target = chans[c].dumps + 40;
    run_traffic(1'b0, cycle + 20 * min_interval);
    rst_n <= 1'b0;
    lock_valid <= 1'b0;
    repeat (4) @(posedge clk);
    expected.delete();
    slews.delete();
    syncs.delete();
    search_known = 0;
    model = new(Channels, codes);
    rst_n <= 1'b1;
    foreach (held[c]) held[c] = 0;
    check_held();
    reg_access(1'b0, set_addr(2, 3), '0, 4'hF, rdata, error);
    checks++;
    if (error || rdata != SetReset[3]) fail("first access after the second reset");
    for (int s = 0; s < 4; s++) begin
      for (int w = 0; w < 8; w++) set_words[s][w] = SetReset[w];
      model.sets[s] = decode_set(set_words[s]);
    end
    for (int c = 0; c < Channels; c++) reg_expect(chan_addr(c, 'hC0), '0);
    program_test_sets();
    for (int c = 0; c < Channels; c++) begin
      chans[c].gen = 0;
      chans[c].target = 60;
    end
    start_all();
    run_traffic(1'b1, 0);
    drain();
    compare_registers();

    $display("%0d checks of the held secondary slots", held_checks);
    $display("%0d entries (%0d live), %0d checks, %0d errors, %0d behaviour failures", entries,
             live_entries, checks, errors, behaviour_failures);
    if (errors == 0 && behaviour_failures == 0) $display("self-test PASSED");
    else $display("self-test FAILED");
    $finish;
  end

  initial begin
    wait (cycle > Watchdog);
    $fatal(1, "watchdog expired");
  end

endmodule
