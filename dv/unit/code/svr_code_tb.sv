// Self-checking unit testbench of the code unit with behavioral prompt trackers.
module svr_code_tb;

  import svr_pkg::*;
  import svr_code_tb_pkg::*;

  parameter int unsigned Engines = 4;

  localparam svr_cfg_t Cfg = '{
      Engines: Engines,
      Bands: 1,
      FftLog2Max: 13,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam int unsigned Channels = 3 * Engines;
  localparam int unsigned Codes = 8;  // slots 0 to 7 carry test codes
  localparam int unsigned ScratchBase = 12288;  // code SRAM words left to host traffic
  localparam int unsigned ScratchWords = 64;
  localparam logic [31:0] RateBpsk1 = 32'h0800_0000;  // 1.023 / 32.736 chip per sample
  localparam logic [31:0] RateBpsk10 = 32'h5000_0000;
  localparam logic [31:0] SlewStep = 32'h1000_0000;  // 1/16 chip per sample
  localparam int unsigned GuardChips = 64;
  localparam int unsigned GoldPairSlot = 5;  // Gold codes on both components
  localparam int unsigned WordOneSamples = 64;
  localparam int unsigned MaxLogged = 20;

  typedef bit chip_array_t[];

  // 1 and 127 chips are too short, the others leave one chip in the last word
  localparam logic [31:0] RefusedLengths[5] = '{32'd1, 32'd127, 32'd129, 32'd993, 32'd16353};
  logic [31:0] refused_lengths[5] = RefusedLengths;

  // CLOCK, RESET AND TIME
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  svr_time_t       time_q;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q.slot <= (time_q.slot == 2'd2) ? 2'd0 : time_q.slot + 1'b1;
      if (time_q.slot == 2'd2) begin
        time_q.sample <= time_q.sample + 1'b1;
      end
    end
  end

  // DEVICE
  logic                    reg_req_valid = 1'b0;
  logic                    reg_req_ready;
  svr_reg_req_t            reg_req = '0;
  logic                    reg_rsp_valid;
  logic                    reg_rsp_ready = 1'b0;
  svr_reg_rsp_t            reg_rsp;
  logic                    cmd_valid = 1'b0;
  logic                    cmd_ready;
  svr_chcmd_t              cmd = '0;
  svr_eng_event_t          event_q              [Engines];
  svr_eng_event_t          event_stage_q        [Engines];
  svr_window_t             window               [Engines];
  svr_sec_req_t            sec_req              [      2];
  svr_sec_rsp_t            sec_rsp              [      2];
  svr_sec_held_t           sec_held = '0;
  logic                    rep_req_valid = 1'b0;
  logic                    rep_req_ready;
  svr_replica_req_t        rep_req = '0;
  logic                    rep_valid;
  logic                    rep_ready = 1'b0;
  svr_replica_rsp_t        rep;
  logic             [15:0] window_miss;

  svr_code #(
      .Cfg(Cfg)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_i         (time_q),
      .reg_req_valid_i(reg_req_valid),
      .reg_req_ready_o(reg_req_ready),
      .reg_req_i      (reg_req),
      .reg_rsp_valid_o(reg_rsp_valid),
      .reg_rsp_ready_i(reg_rsp_ready),
      .reg_rsp_o      (reg_rsp),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .event_i        (event_q),
      .window_o       (window),
      .sec_req_i      (sec_req),
      .sec_rsp_o      (sec_rsp),
      .sec_held_i     (sec_held),
      .rep_req_valid_i(rep_req_valid),
      .rep_req_ready_o(rep_req_ready),
      .rep_req_i      (rep_req),
      .rep_valid_o    (rep_valid),
      .rep_ready_i    (rep_ready),
      .rep_o          (rep),
      .window_miss_o  (window_miss)
  );

  // ERRORS
  int unsigned errors = 0;
  int unsigned window_checks = 0;
  int unsigned word_checks = 0;
  int unsigned commits_seen = 0;
  int unsigned starts_seen = 0;
  int unsigned replicas_checked = 0;
  int unsigned sec_checks = 0;
  int unsigned host_checks = 0;
  int unsigned host_worst = 0;
  int unsigned refusals_checked = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxLogged) begin
      $display("%0t ERROR %s", $time, message);
    end
  endfunction

  // REFERENCE CODES
  chip_array_t code_chips[2*Codes];  // index 2 x slot + component
  int unsigned code_length[Codes];
  bit code_single[Codes];
  bit code_lfsr[2*Codes];
  int unsigned code_base[2*Codes];
  int unsigned lfsr_words[2*Codes][4];  // A taps, A init, B taps, B init
  bit [127:0] sec_chips[64][2];
  int unsigned sec_length[64][2];
  int unsigned slot_pool[$];

  function automatic bit ref_chip(int unsigned slot, int unsigned comp, int unsigned chip);
    int unsigned source = code_single[slot] ? 0 : comp;
    return code_chips[2*slot+source][chip];
  endfunction

  function automatic void random_code(int unsigned index, int unsigned length);
    code_chips[index] = new[length];
    foreach (code_chips[index][chip]) code_chips[index][chip] = 1'($urandom);
  endfunction

  function automatic int unsigned random_state(int unsigned stages);
    int unsigned state;
    do state = $urandom & ((1 << stages) - 1); while (state == 0);
    return state;
  endfunction

  task automatic build_codes();
    chip_array_t ca;
    chip_array_t ca_check;
    int unsigned g2_init = 0;
    int unsigned g2 = 32'h3FF;

    // memory codes of 1,023, 4,092 and 10,230 chips, 16,384 and a whole last word
    code_length = '{1023, 4092, 10230, 1023, 10230, 10230, 16384, 1024};
    code_single = '{0, 0, 0, 1, 0, 0, 1, 0};
    code_base   = '{0, 32, 64, 192, 320, 640, 0, 0, 0, 960, 0, 0, 1280, 0, 1792, 1824};
    foreach (code_lfsr[index]) code_lfsr[index] = 1'b0;
    for (int slot = 0; slot < Codes; slot++) begin
      for (int comp = 0; comp < 2; comp++) begin
        random_code(2 * slot + comp, code_length[slot]);
      end
    end

    // C/A code of PRN 1 (cells 2 and 6) from the ICD form, whose first ten
    // chips are 1440 octal
    ca_code(2, 6, ca);
    if ({ca[0], ca[1], ca[2], ca[3], ca[4], ca[5], ca[6], ca[7], ca[8], ca[9]} != 10'o1440) begin
      fail("reference C/A code of PRN 1 does not start with 1440 octal");
    end

    // The pair form needs the G2 state whose cell 10 gives the selected
    // cells' sequence. Every state on the G2 cycle is tried.
    begin
      bit [10:1] g1 = '1;
      bit g2_wanted[40];
      for (int chip = 0; chip < 40; chip++) begin
        g2_wanted[chip] = ca[chip] ^ g1[10];
        g1 = {g1[9:1], g1[3] ^ g1[10]};
      end
      for (int unsigned step = 0; step < 1023 && g2_init == 0; step++) begin
        bit match = 1'b1;
        int unsigned probe = g2;
        for (int chip = 0; chip < 40; chip++) begin
          if (probe[9] != g2_wanted[chip]) match = 1'b0;
          probe = ((probe << 1) | 32'($countones(probe & 32'h3A6) % 2)) & 32'h3FF;
        end
        if (match) g2_init = g2;
        g2 = ((g2 << 1) | 32'($countones(g2 & 32'h3A6) % 2)) & 32'h3FF;
      end
    end
    if (g2_init == 0) fail("no G2 state reproduces PRN 1");
    code_lfsr[6]  = 1'b1;
    lfsr_words[6] = '{32'h204, 32'h3FF, 32'h3A6, g2_init};
    lfsr_code(32'h204, 32'h3FF, 0, 32'h3A6, g2_init, 0, 1023, ca_check);
    foreach (ca[chip]) begin
      if (ca[chip] != ca_check[chip]) begin
        fail($sformatf("pair form of PRN 1 differs from the ICD form at chip %0d", chip));
        break;
      end
    end
    code_chips[6] = ca;

    // 13-stage pair with register A short-cycled at 8,190 and a 10,230 chip period
    code_lfsr[8]  = 1'b1;
    lfsr_words[8] = '{32'h1B00, 32'h1FFF | (8190 << 16), 32'h18ED, random_state(13)};
    lfsr_code(lfsr_words[8][0], 32'h1FFF, 8190, lfsr_words[8][2], lfsr_words[8][3], 0, 10230,
              code_chips[8]);

    // two 14-stage pairs truncated at 10,230 chips, B short-cycled in the data code
    for (int comp = 0; comp < 2; comp++) begin
      int unsigned index = 10 + comp;
      int unsigned taps_a = 32'h2000 | ($urandom & 32'h1FFF);
      int unsigned taps_b = 32'h2000 | ($urandom & 32'h1FFF);
      int unsigned init_a = random_state(14);
      int unsigned init_b = random_state(14);
      int unsigned cycle_b = (comp == 1) ? 5001 : 0;
      code_lfsr[index]  = 1'b1;
      lfsr_words[index] = '{taps_a, init_a, taps_b, init_b | (cycle_b << 16)};
      lfsr_code(taps_a, init_a, 0, taps_b, init_b, cycle_b, 10230, code_chips[index]);
    end

    for (int slot = 0; slot < 64; slot++) begin
      for (int comp = 0; comp < 2; comp++) begin
        sec_length[slot][comp] = $urandom_range(0, 128);
        sec_chips[slot][comp]  = {$urandom, $urandom, $urandom, $urandom};
      end
    end
  endtask

  // HOST
  semaphore host_lock = new(1);

  task automatic host_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                             output int unsigned latency);
    host_lock.get(1);
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req       = '{write: write, addr: addr, wdata: wdata, strb: strb};
    latency       = 0;
    while (!reg_req_ready) begin
      @(negedge clk);
      latency++;
    end
    @(negedge clk);
    reg_req_valid = 1'b0;
    forever begin
      reg_rsp_ready = ($urandom_range(0, 3) != 0);
      if (reg_rsp_valid && reg_rsp_ready) begin
        rdata = reg_rsp.rdata;
        error = reg_rsp.error;
        break;
      end
      @(negedge clk);
      latency++;
    end
    @(negedge clk);
    reg_rsp_ready = 1'b0;
    host_lock.put(1);
  endtask

  task automatic host_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    int unsigned latency;
    host_access(1'b1, addr, data, 4'hF, rdata, error, latency);
    if (error) fail($sformatf("write of 0x%05h answered an error", addr));
  endtask

  task automatic host_expect(input logic [19:0] addr, input logic [31:0] expected,
                             input bit expect_error);
    logic [31:0] rdata;
    bit error;
    int unsigned latency;
    host_access(1'b0, addr, '0, 4'hF, rdata, error, latency);
    host_checks++;
    if (latency > host_worst) host_worst = latency;
    if (error != expect_error) begin
      fail($sformatf("read of 0x%05h: error %0d, expected %0d", addr, error, expect_error));
    end else if (!error && rdata !== expected) begin
      fail($sformatf("read of 0x%05h: 0x%08h, expected 0x%08h", addr, rdata, expected));
    end
  endtask

  function automatic logic [19:0] slot_reg(int unsigned slot, int unsigned word);
    return 20'h05000 + 20'(64 * slot + 4 * word);
  endfunction

  function automatic logic [31:0] code_word(int unsigned index, int unsigned word);
    logic [31:0] chips = '0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (32 * word + bit_index < code_chips[index].size()) begin
        chips[bit_index] = code_chips[index][32*word+bit_index];
      end
    end
    return chips;
  endfunction

  logic [31:0] scratch[ScratchWords];

  task automatic program_codes();
    for (int slot = 0; slot < Codes; slot++) begin
      for (int comp = 0; comp < 2; comp++) begin
        int unsigned index = 2 * slot + comp;
        if (comp == 1 && code_single[slot]) continue;
        if (code_lfsr[index]) begin
          for (int word = 0; word < 4; word++) begin
            host_write(slot_reg(slot, 5 + 5 * comp + word), lfsr_words[index][word]);
          end
        end else begin
          for (int word = 0; word < (code_length[slot] + 31) / 32; word++) begin
            host_write(20'h10000 + 20'(4 * (code_base[index] + word)), code_word(index, word));
          end
        end
        host_write(slot_reg(slot, 4 + 5 * comp), code_base[index] | (32'(code_lfsr[index]) << 16));
      end
      host_write(slot_reg(slot, 0),
                 (code_length[slot] & 32'h3FFF) | (32'(code_single[slot]) << 16));
    end

    for (int slot = 0; slot < 64; slot++) begin
      for (int comp = 0; comp < 2; comp++) begin
        host_write(slot_reg(slot, 1 + comp), sec_length[slot][comp]);
        for (int word = 0; word < 4; word++) begin
          host_write(20'h06000 + 20'(32 * slot + 16 * comp + 4 * word),
                     sec_chips[slot][comp][32*word+:32]);
        end
      end
    end

    for (int word = 0; word < ScratchWords; word++) begin
      scratch[word] = $urandom;
      host_write(20'h10000 + 20'(4 * (ScratchBase + word)), scratch[word]);
    end
  endtask

  task automatic register_checks();
    logic [31:0] rdata;
    bit error;
    int unsigned latency;

    // field masks and reserved bits
    host_write(slot_reg(63, 0), 32'hFFFF_FFFF);
    host_expect(slot_reg(63, 0), 32'h0001_3FFF, 1'b0);
    host_write(slot_reg(63, 6), 32'hFFFF_FFFF);
    host_expect(slot_reg(63, 6), 32'h3FFF_3FFF, 1'b0);
    host_write(slot_reg(63, 5), 32'hFFFF_FFFF);
    host_expect(slot_reg(63, 5), 32'h0000_3FFF, 1'b0);
    host_access(1'b1, slot_reg(63, 0), 32'h0000_0000, 4'b0100, rdata, error, latency);
    if (error) fail("write of the single flag alone answered an error");
    host_expect(slot_reg(63, 0), 32'h0000_3FFF, 1'b0);

    // lengths that cannot be kept in the ring are refused and change nothing
    foreach (refused_lengths[index]) begin
      host_access(1'b1, slot_reg(63, 0), refused_lengths[index], 4'hF, rdata, error, latency);
      if (!error) fail($sformatf("code length %0d accepted", refused_lengths[index]));
    end
    host_access(1'b1, slot_reg(63, 0), 32'h0000_1234, 4'b0001, rdata, error, latency);
    if (!error) fail("write of one byte of the code length accepted");
    host_expect(slot_reg(63, 0), 32'h0000_3FFF, 1'b0);
    host_write(slot_reg(63, 0), 32'd160);
    host_expect(slot_reg(63, 0), 32'd160, 1'b0);
    host_write(slot_reg(63, 0), 32'h0001_0000);
    host_expect(slot_reg(63, 0), 32'h0001_0000, 1'b0);

    // a slot and its code memory words are refused while a search streams them
    replica_in_use_checks();

    // unmapped words answer an error
    host_expect(slot_reg(0, 3), '0, 1'b1);
    host_expect(slot_reg(5, 14), '0, 1'b1);
    host_expect(slot_reg(5, 15), '0, 1'b1);
    host_expect(20'h06800, '0, 1'b1);
    host_expect(20'h07000, '0, 1'b1);
    host_access(1'b1, slot_reg(0, 3), 32'h1, 4'hF, rdata, error, latency);
    if (!error) fail("write to an unmapped slot word answered OKAY");

    // programmed values read back
    for (int slot = 0; slot < Codes; slot++) begin
      host_expect(slot_reg(slot, 0),
                  (code_length[slot] & 32'h3FFF) | (32'(code_single[slot]) << 16), 1'b0);
      host_expect(slot_reg(slot, 1), sec_length[slot][0], 1'b0);
      host_expect(slot_reg(slot, 2), sec_length[slot][1], 1'b0);
    end
    host_expect(slot_reg(3, 8), lfsr_words[6][3], 1'b0);
    host_expect(20'h06000 + 20'(32 * 9 + 16 + 8), sec_chips[9][1][64+:32], 1'b0);
    host_expect(20'h10000 + 20'(4 * (code_base[4] + 7)), code_word(4, 7), 1'b0);

    // partial write of a code SRAM word that no code uses
    host_access(1'b1, 20'h10000 + 20'(4 * ScratchBase), 32'hA5C3_0F96, 4'b0110, rdata, error,
                latency);
    scratch[0] = {scratch[0][31:24], 16'hC30F, scratch[0][7:0]};
    host_expect(20'h10000 + 20'(4 * ScratchBase), scratch[0], 1'b0);
  endtask

  // CHANNEL MODEL
  typedef enum int {
    ModeIdle,
    ModeWait,
    ModeDry,
    ModeTrack
  } mode_e;

  typedef struct {
    mode_e           mode;
    int unsigned     cur;
    int unsigned     pend;
    bit              has_pend;
    bit              armed;
    longint unsigned start_sample;
    int unsigned     chip;
    logic [31:0]     frac;
    logic [31:0]     rate;
    bit              slew;
    int unsigned     guard;
    bit              fresh;
    bit              wrapped;       // an epoch without a commit since the last commit
    longint unsigned pend_cycle;
    longint unsigned started;       // sample of the first epoch after a start
  } chan_t;

  typedef struct {
    svr_cmd_op_e op;
    int unsigned channel;
    int unsigned slot;
    int unsigned lead;
    bit          fast;
    bit          slew;
    bit          at_end;  // start on the last chip, the first epoch in the next sample
  } order_t;

  chan_t  chans              [Channels];
  order_t orders             [       $];
  order_t order_live;
  bit     order_taken = 1'b0;
  bit     checking = 1'b0;

  function automatic bit chan_rate_fast(int unsigned channel);
    return channel % 3 != 2;
  endfunction

  // COMMAND DRIVER
  initial begin
    forever begin
      @(negedge clk);
      if (cmd_valid && order_taken) begin
        cmd_valid   = 1'b0;
        order_taken = 1'b0;
      end
      if (!cmd_valid && orders.size() != 0) begin
        order_live = orders.pop_front();
        cmd = '0;
        cmd.op = order_live.op;
        cmd.channel = ChannelW'(order_live.channel);
        cmd.words.code_slot = CodeSlotW'(order_live.slot);
        cmd.words.code_inc = order_live.fast ? RateBpsk10 : RateBpsk1;
        cmd.start_sample = time_q.sample + 48'(order_live.lead);
        // most starts sit near the end of the code so that the first epoch comes soon
        cmd.start_chip = ChipW
            '(($urandom_range(0, 3) == 0) ? $urandom_range(0, code_length[order_live.slot] - 1) :
              code_length[order_live.slot] - 1 - $urandom_range(0, 600));
        cmd.start_frac = $urandom;
        if (order_live.at_end) begin
          cmd.start_chip = ChipW'(code_length[order_live.slot] - 1);
          cmd.start_frac = '1;
        end
        cmd_valid = 1'b1;
      end
    end
  end

  // TRACKERS AND WINDOW CHECKS
  function automatic void take_order();
    chan_t chan;
    chan = chans[32'(cmd.channel)];
    unique case (cmd.op)
      CmdStart: begin
        chan.mode         = ModeWait;
        chan.pend         = 32'(cmd.words.code_slot);
        chan.has_pend     = 1'b1;
        chan.armed        = 1'b0;
        chan.start_sample = 64'(cmd.start_sample);
        chan.chip         = 32'(cmd.start_chip);
        chan.frac         = cmd.start_frac;
        chan.rate         = cmd.words.code_inc;
        chan.slew         = order_live.slew;
        chan.pend_cycle   = cycle;
      end
      CmdArm: begin
        chan.pend       = 32'(cmd.words.code_slot);
        chan.has_pend   = 1'b1;
        chan.armed      = 1'b1;
        chan.guard      = 0;
        chan.pend_cycle = cycle;
      end
      CmdStop: begin
        chan.mode     = ModeIdle;
        chan.has_pend = 1'b0;
        chan.armed    = 1'b0;
      end
      default: ;
    endcase
    chans[32'(cmd.channel)] = chan;
  endfunction

  function automatic svr_eng_event_t step_channel(int unsigned channel, longint unsigned sample);
    svr_eng_event_t happened = '0;
    chan_t chan = chans[channel];
    happened.slot   = SlotW'(channel % 3);
    happened.sample = SampleW'(sample);
    unique case (chan.mode)
      ModeWait: begin
        if (sample == chan.start_sample) begin
          chan.mode      = ModeDry;
          happened.valid = 1'b1;
          happened.chip  = ChipW'(chan.chip);
        end
      end
      ModeDry, ModeTrack: begin
        logic [32:0] total;
        int unsigned length;
        length = code_length[(chan.mode==ModeDry)?chan.pend : chan.cur];
        total = {1'b0, chan.frac} + {1'b0, chan.rate} + (chan.slew ? {1'b0, SlewStep} : '0);
        chan.frac = total[31:0];
        if (total[32]) begin
          chan.chip++;
          if (chan.armed) chan.guard++;
        end
        happened.valid = 1'b1;
        if (chan.chip == length) begin
          happened.epoch = 1'b1;
          chan.chip      = 0;
          if (chan.mode == ModeDry || (chan.armed && chan.guard >= GuardChips)) begin
            happened.committed = 1'b1;
            if (chan.mode == ModeDry) begin
              starts_seen++;
              chan.started = sample;
            end else begin
              commits_seen++;
              chan.started = 0;
            end
            chan.mode     = ModeTrack;
            chan.cur      = chan.pend;
            chan.has_pend = 1'b0;
            chan.armed    = 1'b0;
            chan.fresh    = 1'b1;
            chan.wrapped  = 1'b0;
          end else begin
            chan.wrapped = 1'b1;
          end
        end else if (chan.chip != 0) begin
          chan.fresh = 1'b0;
        end
        happened.chip = ChipW'(chan.chip);
      end
      default: ;
    endcase
    chans[channel] = chan;
    return happened;
  endfunction

  function automatic void check_window(int unsigned engine, int unsigned channel,
                                       svr_window_t shown);
    chan_t chan = chans[channel];
    int unsigned length = code_length[chan.cur];
    int unsigned words = (length + 31) / 32;
    int unsigned needed[$];

    if (chan.mode != ModeTrack) return;
    window_checks++;

    if (shown.length != ChipW'(length)) begin
      fail($sformatf("channel %0d length %0d, expected %0d", channel, shown.length, length));
    end
    if (chan.has_pend && cycle - chan.pend_cycle > 40) begin
      if (shown.length_next != ChipW'(code_length[chan.pend])) begin
        fail($sformatf("channel %0d pending length %0d", channel, shown.length_next));
      end
    end else if (!chan.has_pend && shown.length_next != ChipW'(length)) begin
      fail($sformatf(
           "channel %0d length_next %0d without a pending code", channel, shown.length_next));
    end

    needed.push_back(chan.chip);
    needed.push_back((chan.chip + 1) % length);
    if (!chan.fresh) needed.push_back((chan.chip + length - 1) % length);

    // One word beyond the earliest arm, and one behind the latest once the
    // word behind belongs to the same code. After a start a Gold component
    // may bring word 1 up to WordOneSamples after the first epoch.
    if (!(chan.started != 0 && 64'(time_q.sample) < chan.started + 64'(WordOneSamples)
          && (code_lfsr[2*chan.cur] || code_lfsr[2*chan.cur+1]))) begin
      needed.push_back((32 * ((chan.chip + 1) % length / 32) + 32) % (32 * words));
    end
    if (!chan.fresh && (chan.wrapped || (chan.chip + length - 1) % length >= 32)) begin
      needed.push_back(
          (32 * ((chan.chip + length - 1) % length / 32) + 32 * words - 32) % (32 * words));
    end

    for (int comp = 0; comp < 2; comp++) begin
      svr_win_word_t [WinWords-1:0] ring;
      ring = (comp == 0) ? shown.pilot : shown.data;
      for (int place = 0; place < WinWords; place++) begin
        if (!ring[place].valid) continue;
        word_checks++;
        if (32'(ring[place].index) >= words) begin
          fail($sformatf(
               "channel %0d comp %0d word index %0d beyond the code",
               channel,
               comp,
               ring[place].index
               ));
          continue;
        end
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          int unsigned chip = 32 * ring[place].index + bit_index;
          if (chip < length && ring[place].chips[bit_index] != ref_chip(chan.cur, comp, chip)) begin
            fail($sformatf(
                 "channel %0d slot %0d comp %0d word %0d chip %0d wrong",
                 channel,
                 chan.cur,
                 comp,
                 ring[place].index,
                 chip
                 ));
            break;
          end
        end
      end
      foreach (needed[need]) begin
        bit found = 1'b0;
        for (int place = 0; place < WinWords; place++) begin
          if (ring[place].valid && 32'(ring[place].index) == needed[need] / 32) found = 1'b1;
        end
        if (!found) begin
          fail($sformatf(
               "channel %0d comp %0d lacks word %0d at chip %0d",
               channel,
               comp,
               needed[need] / 32,
               chan.chip
               ));
        end
      end
    end
  endfunction

  // The engine count is a variable here, so that Verilator keeps the loop
  // and does not copy the tracker and the check into it once per engine.
  int unsigned engines_run = Engines;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int engine = 0; engine < Engines; engine++) begin
        event_q[engine]       <= '0;
        event_stage_q[engine] <= '0;
      end
    end else begin
      svr_eng_event_t happened[Engines];
      cycle++;
      if (cmd_valid && cmd_ready) begin
        take_order();
        order_taken = 1'b1;
      end
      for (int engine = 0; engine < engines_run; engine++) begin
        automatic int unsigned channel = 3 * engine + 32'(time_q.slot);
        if (checking) check_window(engine, channel, window[engine]);
        happened[engine] = step_channel(channel, 64'(time_q.sample));
      end
      event_stage_q <= happened;
      event_q       <= event_stage_q;
    end
  end

  // SECONDARY PORTS
  svr_sec_req_t sec_sent      [2][2];  // requests of the last two clocks, oldest first
  bit           sec_on = 1'b0;

  initial begin
    sec_req = '{default: '0};
    forever begin
      @(negedge clk);
      for (int port = 0; port < 2; port++) begin
        if (sec_on) begin
          automatic svr_sec_req_t asked = sec_sent[port][0];
          automatic bit expected = sec_chips[asked.slot][asked.comp][asked.index];
          sec_checks++;
          if (sec_rsp[port].chip != expected
              || sec_rsp[port].length != SecLenW'(sec_length[asked.slot][asked.comp])) begin
            fail($sformatf(
                 "secondary port %0d slot %0d comp %0d chip %0d: %0d/%0d",
                 port,
                 asked.slot,
                 asked.comp,
                 asked.index,
                 sec_rsp[port].chip,
                 sec_rsp[port].length
                 ));
          end
        end
        begin
          svr_sec_req_t asking;
          asking.slot       = CodeSlotW'($urandom);
          asking.comp       = svr_comp_e'($urandom_range(0, 1));
          asking.index      = SecIdxW'($urandom);
          sec_req[port]     = asking;
          sec_sent[port][0] = sec_sent[port][1];
          sec_sent[port][1] = asking;
        end
      end
    end
  end

  // REPLICA PORT
  task automatic replica_request(int unsigned slot, int unsigned comp);
    @(negedge clk);
    rep_req_valid = 1'b1;
    rep_req       = '{slot: CodeSlotW'(slot), comp: svr_comp_e'(comp)};
    while (!rep_req_ready) @(negedge clk);
    @(negedge clk);
    rep_req_valid = 1'b0;
  endtask

  task automatic replica_take(int unsigned slot, int unsigned comp);
    int unsigned length = code_length[slot];
    int unsigned words = (length + 31) / 32;
    int unsigned beat = 0;
    bit done = 1'b0;

    while (!done) begin
      rep_ready = ($urandom_range(0, 2) != 0);
      if (rep_valid && rep_ready) begin
        int unsigned count = (beat == words - 1) ? length - 32 * beat : 32;
        if (rep.count != 6'(count) || rep.last != (beat == words - 1)) begin
          fail($sformatf(
               "replica slot %0d beat %0d count %0d last %0d", slot, beat, rep.count, rep.last));
        end
        for (int bit_index = 0; bit_index < count; bit_index++) begin
          if (rep.chips[bit_index] != ref_chip(slot, comp, 32 * beat + bit_index)) begin
            fail($sformatf(
                 "replica slot %0d comp %0d chip %0d wrong", slot, comp, 32 * beat + bit_index));
            break;
          end
        end
        done = rep.last || beat == words - 1;
        beat++;
      end
      @(negedge clk);
    end
    rep_ready = 1'b0;
    replicas_checked++;
  endtask

  task automatic replica_check(int unsigned slot, int unsigned comp);
    replica_request(slot, comp);
    replica_take(slot, comp);
  endtask

  // Writes to a slot that a stalled replica stream reads, and to the words
  // of its streamed component, are refused. The data component's words of
  // the same slot and another slot are accepted. Every write carries other
  // data, so a write that went through shows in the read back or the stream.
  task automatic expect_refused(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    int unsigned latency;
    host_access(1'b1, addr, data, 4'hF, rdata, error, latency);
    refusals_checked++;
    if (!error) fail($sformatf("write of 0x%05h to a code in use answered OKAY", addr));
  endtask

  // Slot 63 holds no channel's code here and stands for the secondary slot of
  // a lock set whose channels are in secondary mode. While svr_lock holds it,
  // its secondary chips and lengths are refused and its other words are not.
  // Once it is let go the same words can be written. Accepted writes carry
  // the stored data, so the secondary lookups still see the model's codes.
  task automatic lock_slot_checks();
    int unsigned slot = 63;
    logic [31:0] source;
    bit error;
    int unsigned latency;
    host_access(1'b0, slot_reg(slot, 4), '0, 4'hF, source, error, latency);
    sec_held = '0;
    sec_held[slot] = 1'b1;
    @(negedge clk);
    expect_refused(20'h06000 + 20'(32 * slot), ~sec_chips[slot][0][31:0]);
    expect_refused(20'h06000 + 20'(32 * slot + 16 + 12), ~sec_chips[slot][1][127:96]);
    expect_refused(slot_reg(slot, 1), sec_length[slot][0] ^ 32'd1);
    expect_refused(slot_reg(slot, 2), sec_length[slot][1] ^ 32'd1);
    host_expect(slot_reg(slot, 1), sec_length[slot][0], 1'b0);
    host_expect(20'h06000 + 20'(32 * slot), sec_chips[slot][0][31:0], 1'b0);
    host_write(slot_reg(slot, 4), source);
    host_write(20'h06000 + 20'(32 * (slot - 1)), sec_chips[slot-1][0][31:0]);
    sec_held[slot] = 1'b0;
    @(negedge clk);
    host_write(20'h06000 + 20'(32 * slot), sec_chips[slot][0][31:0]);
    host_write(slot_reg(slot, 1), sec_length[slot][0]);
  endtask

  task automatic replica_in_use_checks();
    logic [31:0] code_reg = (code_length[0] & 32'h3FFF) | (32'(code_single[0]) << 16);
    replica_request(0, 0);
    expect_refused(slot_reg(0, 0), code_reg ^ 32'h1);
    expect_refused(slot_reg(0, 5), 32'h1234);
    expect_refused(slot_reg(0, 1), 32'd7);
    expect_refused(20'h06000 + 20'd4, ~sec_chips[0][0][32+:32]);
    expect_refused(20'h10000 + 20'(4 * (code_base[0] + 5)), ~code_word(0, 5));
    expect_refused(20'h10000 + 20'(4 * (code_base[0] + 31)), ~code_word(0, 31));
    host_write(20'h10000 + 20'(4 * code_base[1]), code_word(1, 0));
    host_write(slot_reg(1, 0), (code_length[1] & 32'h3FFF) | (32'(code_single[1]) << 16));
    host_expect(slot_reg(0, 0), code_reg, 1'b0);
    host_expect(20'h06000 + 20'd4, sec_chips[0][0][32+:32], 1'b0);
    replica_take(0, 0);
    host_expect(20'h10000 + 20'(4 * (code_base[0] + 5)), code_word(0, 5), 1'b0);
  endtask

  // HOST TRAFFIC
  // A channel that tracks with nothing pending holds its slot and its memory
  // words in use, whatever the unit does next, so writes to them are refused.
  task automatic in_use_traffic();
    int unsigned channel = $urandom_range(0, Channels - 1);
    int unsigned slot;
    int unsigned comp;
    int unsigned index;
    if (chans[channel].mode != ModeTrack || chans[channel].has_pend) return;
    slot = chans[channel].cur;
    comp = $urandom_range(0, 1);
    index = 2 * slot + (code_single[slot] ? 0 : comp);
    unique case ($urandom_range(0, 2))
      0: expect_refused(slot_reg(slot, $urandom_range(0, 2)), 32'h5A);
      1: expect_refused(20'h06000 + 20'(32 * slot + 16 * comp), ~sec_chips[slot][comp][31:0]);
      default: begin
        if (code_lfsr[index]) begin
          expect_refused(slot_reg(slot, 5 + 5 * comp), 32'h0);
        end else begin
          automatic int unsigned word = $urandom_range(0, (code_length[slot] + 31) / 32 - 1);
          expect_refused(20'h10000 + 20'(4 * (code_base[index] + word)), ~code_word(index, word));
        end
      end
    endcase
  endtask

  task automatic host_traffic();
    int unsigned pick = $urandom_range(0, 11);
    int unsigned word = $urandom_range(0, ScratchWords - 1);
    logic [19:0] addr = 20'h10000 + 20'(4 * (ScratchBase + word));
    logic [31:0] rdata;
    bit error;
    int unsigned latency;
    if (pick < 4) begin
      logic [31:0] data = $urandom;
      logic [ 3:0] strb = 4'($urandom_range(1, 15));
      host_access(1'b1, addr, data, strb, rdata, error, latency);
      if (latency > host_worst) host_worst = latency;
      if (error) fail($sformatf("write of scratch word %0d answered an error", word));
      for (int lane = 0; lane < 4; lane++) begin
        if (strb[lane]) scratch[word][8*lane+:8] = data[8*lane+:8];
      end
    end else if (pick < 8) begin
      host_expect(addr, scratch[word], 1'b0);
    end else if (pick == 8) begin
      int unsigned slot = $urandom_range(0, Codes - 1);
      host_expect(slot_reg(slot, 0),
                  (code_length[slot] & 32'h3FFF) | (32'(code_single[slot]) << 16), 1'b0);
    end else if (pick == 9) begin
      host_expect(slot_reg($urandom_range(0, 63), 3), '0, 1'b1);
    end else begin
      in_use_traffic();
    end
  endtask

  // SCENARIO
  function automatic int unsigned pick_slot();
    return slot_pool[$urandom_range(0, slot_pool.size()-1)];
  endfunction

  function automatic void order_start(int unsigned channel, int unsigned lead, bit all_fast);
    order_t order;
    order.op      = CmdStart;
    order.channel = channel;
    order.slot    = pick_slot();
    order.lead    = lead;
    order.fast    = all_fast || chan_rate_fast(channel);
    order.slew    = all_fast || (channel % 2 == 0);
    order.at_end  = 1'b0;
    orders.push_back(order);
  endfunction

  // The three channels of an engine on Gold codes in both components, each
  // started at the minimum lead on the last chip, so that six prefetches
  // race three first epochs.
  function automatic void order_gold_burst(int unsigned engine);
    for (int unsigned slot = 0; slot < 3; slot++) begin
      order_t order;
      order.op      = CmdStart;
      order.channel = 3 * engine + slot;
      order.slot    = GoldPairSlot;
      order.lead    = StartLead;
      order.fast    = 1'b1;
      order.slew    = 1'b1;
      order.at_end  = 1'b1;
      orders.push_back(order);
    end
  endfunction

  // WATCHDOG
  // A unit that stops answering leaves a wait of the test open for good, so the
  // run is stopped at four times its nominal length.
  initial begin
    int unsigned     run_samples;
    longint unsigned limit;

    if (!$value$plusargs("samples=%d", run_samples)) run_samples = 40000;
    limit = 4 * SlotsPerSample * longint'(run_samples) + 200_000;
    wait (cycle > limit);
    $fatal(1, "watchdog: still running after %0d clocks", cycle);
  end

  initial begin
    int unsigned samples;
    int unsigned seed;
    bit all_fast;
    string pool;
    string rates;
    bit stop_run;

    if (!$value$plusargs("samples=%d", samples)) samples = 40000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pool=%s", pool)) pool = "all";
    all_fast = $test$plusargs("all_fast");
    stop_run = 1'b0;
    void'($urandom(seed));

    unique case (pool)
      "memory": slot_pool = '{0, 1, 2, 6, 7};
      "lfsr":   slot_pool = '{3, 4, 5};
      "long":   slot_pool = '{2, 4, 5};
      default:  slot_pool = '{0, 1, 2, 3, 4, 5, 6, 7};
    endcase

    for (int channel = 0; channel < Channels; channel++) begin
      chans[channel] = '{mode: ModeIdle, default: 0};
    end

    repeat (10) @(posedge clk);
    rst_n = 1'b1;

    build_codes();
    program_codes();
    register_checks();
    lock_slot_checks();
    rates = all_fast ? "BPSK(10) with full slew on every channel" : "mixed rates";
    $display("svr_code_tb: %0d engines, pool %s, %s, codes programmed at cycle %0d", Engines, pool,
             rates, cycle);

    checking = 1'b1;
    sec_on   = 1'b1;
    order_gold_burst(0);
    for (int channel = 3; channel < Channels; channel++) begin
      order_start(channel, 100 + 10 * channel, all_fast);
    end

    fork
      begin
        wait (time_q.sample >= 48'(samples));
        stop_run = 1'b1;
      end
      begin
        while (!stop_run) begin
          automatic int unsigned slot = $urandom_range(0, Codes - 1);
          replica_check(slot, $urandom_range(0, 1));
          repeat ($urandom_range(10, 2000)) @(negedge clk);
        end
      end
      begin
        while (!stop_run) begin
          host_traffic();
          repeat ($urandom_range(0, 300)) @(negedge clk);
        end
      end
      begin
        // arms, restarts and stops on random channels
        while (!stop_run) begin
          automatic int unsigned channel = $urandom_range(0, Channels - 1);
          automatic int unsigned choice = $urandom_range(0, 9);
          repeat ($urandom_range(200, 1500)) @(negedge clk);
          if (orders.size() != 0) continue;
          if (choice < 6 && chans[channel].mode == ModeTrack && !chans[channel].has_pend) begin
            order_t order;
            order.op      = CmdArm;
            order.channel = channel;
            order.slot    = pick_slot();
            order.at_end  = 1'b0;
            orders.push_back(order);
          end else if (choice < 8) begin
            order_start(channel, $urandom_range(64 + 8, 400), all_fast);
          end else if (chans[channel].mode == ModeTrack) begin
            order_t order;
            order.op      = CmdStop;
            order.channel = channel;
            order.at_end  = 1'b0;
            orders.push_back(order);
            repeat ($urandom_range(50, 500)) @(negedge clk);
            order_start(channel, $urandom_range(64 + 8, 400), all_fast);
          end
        end
      end
    join

    repeat (20) @(negedge clk);
    if (window_miss != 0) fail($sformatf("window_miss_o counted %0d misses", window_miss));
    if (starts_seen < Channels) fail($sformatf("only %0d starts took effect", starts_seen));

    $display("svr_code_tb: %0d window checks, %0d words, %0d starts, %0d commits", window_checks,
             word_checks, starts_seen, commits_seen);
    $display("svr_code_tb: %0d writes to codes in use refused", refusals_checked);
    $display(
        "svr_code_tb: %0d replica streams, %0d secondary reads, %0d host reads, worst host wait %0d clocks",
        replicas_checked, sec_checks, host_checks, host_worst);
    if (errors != 0) begin
      $fatal(1, "svr_code_tb FAILED with %0d errors", errors);
    end
    $display("svr_code_tb PASSED after %0d samples", samples);
    $finish;
  end

endmodule
