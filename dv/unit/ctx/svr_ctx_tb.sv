// Unit testbench of the channel context unit against behavioral engines.
module svr_ctx_tb #(
    parameter int unsigned Engines = 16
);

  import svr_pkg::*;

  localparam svr_cfg_t Cfg = '{
      Engines: Engines,
      Bands: 2,
      FftLog2Max: 15,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam int unsigned Channels = SlotsPerSample * Engines;
  localparam int unsigned SnapDelay = 48;
  localparam logic [19:0] TimebaseBase = 20'h0_1000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  localparam time ClockPeriod = 10;
  always #(ClockPeriod / 2) clk = ~clk;

  // DUT PORTS
  svr_time_t                             now;
  logic                                  reg_req_valid = 1'b0;
  logic                                  reg_req_ready;
  svr_reg_req_t                          reg_req = '0;
  logic                                  reg_rsp_valid;
  logic                                  reg_rsp_ready = 1'b0;
  svr_reg_rsp_t                          reg_rsp;
  logic                                  corr_cmd_valid;
  logic                                  corr_cmd_ready;
  svr_chcmd_t                            corr_cmd;
  logic                                  code_cmd_valid;
  logic                                  code_cmd_ready;
  svr_chcmd_t                            code_cmd;
  svr_eng_event_t                        events               [ Engines];
  logic                                  reseed_valid;
  logic                                  reseed_ready = 1'b0;
  svr_reseed_t                           reseed;
  logic                                  slew_valid = 1'b0;
  logic                                  slew_ready;
  svr_slew_req_t                         slew = '0;
  logic                                  sync_valid = 1'b0;
  logic                                  sync_ready;
  svr_sync_t                             sync = '0;
  logic           [MaxChannels-1:0][3:0] lock_status = '0;
  logic                                  start_valid = 1'b0;
  logic                                  start_ready;
  svr_start_req_t                        start_req = '0;
  logic                                  start_rsp_valid;
  svr_start_rsp_t                        start_rsp;
  logic                                  snap_rd_valid;
  logic           [   ChannelW-1:0]      snap_rd_channel;
  svr_snapshot_t                         snap_rd_data;
  logic                                  rec_valid;
  logic                                  rec_ready = 1'b0;
  svr_rec_beat_t                         rec_beat;
  logic                                  stale_write;
  logic                                  tic;
  logic           [   RecDropW-1:0]      rec_drop;
  logic                                  dump_rd_valid;
  logic           [   ChannelW-1:0]      dump_rd_channel;
  svr_dump_info_t                        dump_info;
  logic           [           15:0]      stage_moduli         [Channels];
  logic                                  hold_engines = 1'b0;

  svr_ctx #(
      .Cfg      (Cfg),
      .SnapDelay(SnapDelay)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_o           (now),
      .reg_req_valid_i  (reg_req_valid),
      .reg_req_ready_o  (reg_req_ready),
      .reg_req_i        (reg_req),
      .reg_rsp_valid_o  (reg_rsp_valid),
      .reg_rsp_ready_i  (reg_rsp_ready),
      .reg_rsp_o        (reg_rsp),
      .corr_cmd_valid_o (corr_cmd_valid),
      .corr_cmd_ready_i (corr_cmd_ready),
      .corr_cmd_o       (corr_cmd),
      .code_cmd_valid_o (code_cmd_valid),
      .code_cmd_ready_i (code_cmd_ready),
      .code_cmd_o       (code_cmd),
      .event_i          (events),
      .reseed_valid_o   (reseed_valid),
      .reseed_ready_i   (reseed_ready),
      .reseed_o         (reseed),
      .slew_valid_i     (slew_valid),
      .slew_ready_o     (slew_ready),
      .slew_i           (slew),
      .sync_valid_i     (sync_valid),
      .sync_ready_o     (sync_ready),
      .sync_i           (sync),
      .lock_status_i    (lock_status),
      .start_valid_i    (start_valid),
      .start_ready_o    (start_ready),
      .start_i          (start_req),
      .start_rsp_valid_o(start_rsp_valid),
      .start_rsp_o      (start_rsp),
      .snap_rd_valid_o  (snap_rd_valid),
      .snap_rd_channel_o(snap_rd_channel),
      .snap_rd_data_i   (snap_rd_data),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_beat_o       (rec_beat),
      .rec_drop_o       (rec_drop),
      .dump_rd_valid_i  (dump_rd_valid),
      .dump_rd_channel_i(dump_rd_channel),
      .dump_info_o      (dump_info),
      .stale_write_o    (stale_write),
      .tic_o            (tic)
  );

  svr_ctx_engine_stub #(
      .Engines(Engines)
  ) u_stub (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (now),
      .corr_valid_i     (corr_cmd_valid),
      .corr_ready_o     (corr_cmd_ready),
      .corr_cmd_i       (corr_cmd),
      .code_valid_i     (code_cmd_valid),
      .code_ready_o     (code_cmd_ready),
      .code_cmd_i       (code_cmd),
      .event_o          (events),
      .snap_rd_valid_i  (snap_rd_valid),
      .snap_rd_channel_i(snap_rd_channel),
      .snap_rd_data_o   (snap_rd_data),
      .stage_moduli_i   (stage_moduli),
      .hold_i           (hold_engines),
      .dump_rd_valid_o  (dump_rd_valid),
      .dump_rd_channel_o(dump_rd_channel),
      .dump_info_i      (dump_info),
      .stale_write_i    (stale_write)
  );

  // BOOKKEEPING
  int                            errors = 0;
  int                            checks = 0;
  svr_chcmd_t                    corr_log           [       $];
  svr_chcmd_t                    code_log           [       $];
  svr_reseed_t                   reseed_log         [       $];
  svr_start_rsp_t                answer_log         [       $];
  int                            stale_pulses = 0;
  int                            tic_pulses = 0;
  bit                            hold_reseed = 1'b0;
  bit                            reseed_always = 1'b0;  // reseed_ready_i held high
  int                            rec_stall = 0;
  bit                            rec_hold = 1'b0;
  byte unsigned                  gen_exp            [Channels];
  bit                            hw_exp             [Channels];

  // Measurement record checking
  bit                            tic_check = 1'b0;
  longint                        tic_next;
  longint                        tic_period;
  longint                        tic_sample_seen;
  int unsigned                   tic_seq_exp = 0;
  bit             [Channels-1:0] meas_en_exp = '0;
  bit             [Channels-1:0] tic_pending = '0;
  int                            records_total = 0;
  int                            tics_checked = 0;
  int                            epoch_hits = 0;
  logic           [        31:0] rec_words          [      16];
  int                            rec_beat_index = 0;
  time                           answer_time;
  longint                        cycle = 0;
  longint                        tic_cycle = 0;
  longint                        drain_max = 0;
  int                            tic_count_exp      [Channels];  // record counts, -1 for the stub's

  // Records of TICs cut short by the next TIC, by TIC sequence
  bit                            busy_mode = 1'b0;
  int unsigned                   busy_seq = 0;
  int                            busy_enabled       [int unsigned];
  int                            busy_received      [int unsigned];
  int                            busy_dropped       [int unsigned];

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  function automatic logic [19:0] chan_addr(int c, int offset);
    return 20'h0_8000 + 20'(c * 256 + offset);
  endfunction

  // MONITORS
  // A clock's index is read at its negative edge and logged at the edge
  // that ends it
  longint clock_index = 0;
  longint reseed_clock_log[$];
  longint reseed_clock;  // clock of the reseed last popped
  longint commit_event_clock[Channels];
  longint handoff_clock;  // clock of the last handoff handshake

  always @(posedge clk) begin
    if (rst_n) begin
      if (corr_cmd_valid && corr_cmd_ready) corr_log.push_back(corr_cmd);
      if (code_cmd_valid && code_cmd_ready) code_log.push_back(code_cmd);
      if (reseed_valid && reseed_ready) begin
        reseed_log.push_back(reseed);
        reseed_clock_log.push_back(clock_index);
      end
      for (int e = 0; e < Engines; e++) begin
        if (events[e].valid && events[e].committed) begin
          commit_event_clock[e*SlotsPerSample+int'(events[e].slot)] = clock_index;
        end
      end
      if (start_rsp_valid) begin
        answer_log.push_back(start_rsp);
        answer_time = $time;
      end
      if (stale_write) stale_pulses++;
    end
    clock_index++;
  end

  always @(negedge clk) begin
    reseed_ready <= !hold_reseed && (reseed_always || $urandom % 3 != 0);
    if (rec_hold) begin
      rec_ready <= 1'b0;
    end else if (rec_stall > 0) begin
      rec_stall--;
      rec_ready <= 1'b0;
    end else if ($urandom % 40 == 0) begin
      rec_stall = 1 + $urandom % 8;
      rec_ready <= 1'b0;
    end else begin
      rec_ready <= ($urandom % 4 != 0);
    end
  end

  // TIC AND RECORD CHECKS
  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n && rec_drop != '0) begin
      if (busy_mode) begin
        if (!busy_dropped.exists(busy_seq - 1)) busy_dropped[busy_seq-1] = 0;
        busy_dropped[busy_seq-1] += int'(rec_drop);
      end else begin
        check(1'b0, $sformatf("%0d measurement records dropped", rec_drop));
      end
    end
    if (rst_n && tic && busy_mode) begin
      busy_seq++;
      busy_enabled[busy_seq]  = $countones(meas_en_exp);
      busy_received[busy_seq] = 0;
      busy_dropped[busy_seq]  = 0;
      tic_cycle               = cycle;
    end
    if (rst_n && tic) begin
      tic_pulses++;
      if (tic_check) begin
        check(tic_pending == '0, $sformatf(
              "TIC at %0d found %0d records of the last TIC unsent",
              now.sample,
              $countones(
                  tic_pending
              )
              ));
        check(longint'(now.sample) == tic_next, $sformatf(
              "TIC at sample %0d, expected %0d", now.sample, tic_next));
        tic_sample_seen = longint'(now.sample);
        tic_next        = tic_next + tic_period;
        tic_seq_exp++;
        tic_pending = meas_en_exp;
        tic_cycle   = cycle;
        tics_checked++;
      end
    end

    if (rst_n && rec_valid && rec_ready) begin
      for (int lane = 0; lane < 4; lane++) begin
        rec_words[rec_beat_index*4+lane] = rec_beat.data[lane*32+:32];
      end
      check(rec_beat.last == (rec_beat_index == 3), "record last flag misplaced");
      rec_beat_index = (rec_beat_index + 1) % 4;
      if (rec_beat_index == 0) begin
        check_record();
      end
    end
  end

  task automatic check_record();
    int c = -1;
    svr_snapshot_t snap;
    records_total++;
    if (busy_mode) begin
      int unsigned seq = rec_words[10];
      c = int'(rec_words[0][11:4]);
      check(busy_received.exists(seq) && c < Channels && meas_en_exp[c], $sformatf(
            "record of channel %0d with TIC sequence %0d", c, seq));
      if (busy_received.exists(seq)) busy_received[seq]++;
      if (seq == busy_seq && c < Channels) begin
        check(rec_words[4] == 32'(u_stub.snapshot[c].chip) &&
                  rec_words[8] == u_stub.tic_carr[c] && rec_words[9] == u_stub.tic_rate[c],
              $sformatf("record of channel %0d in a cut TIC", c));
      end
      if (cycle - tic_cycle > drain_max) drain_max = cycle - tic_cycle;
      return;
    end
    for (int k = Channels - 1; k >= 0; k--) begin
      if (tic_pending[k]) c = k;
    end
    if (!tic_check) begin
      return;
    end
    if (c < 0) begin
      check(1'b0, "measurement record with no enabled channel left");
      return;
    end
    tic_pending[c] = 1'b0;
    if (tic_pending == '0 && cycle - tic_cycle > drain_max) drain_max = cycle - tic_cycle;
    snap = u_stub.snapshot[c];
    check(rec_words[0] == {11'd0, snap.running, snap.gen, 8'(c), 4'd2}, $sformatf(
          "record word 0 %h for channel %0d", rec_words[0], c));
    check(rec_words[1] == {tic_seq_exp[15:0], 16'd0}, $sformatf("record word 1 %h", rec_words[1]));
    check(rec_words[2] == tic_sample_seen[31:0], "record TIC sample low");
    begin
      logic [15:0] counts = (tic_count_exp[c] >= 0) ? 16'(tic_count_exp[c]) : u_stub.tic_epoch[c];
      check(rec_words[3] == {counts, 16'(tic_sample_seen >> 32)}, $sformatf(
            "channel %0d epoch counts %h, expected %h", c, rec_words[3][31:16], counts));
    end
    check(rec_words[4] == 32'(snap.chip), "record code chip");
    check(rec_words[5] == snap.frac, "record code fraction");
    check(rec_words[6] == snap.carr_phase, "record carrier phase");
    check(rec_words[7] == snap.carr_cycles, "record carrier cycles");
    check(rec_words[8] == u_stub.tic_carr[c], $sformatf(
          "channel %0d carrier increment %h, expected %h", c, rec_words[8], u_stub.tic_carr[c]));
    check(rec_words[9] == u_stub.tic_rate[c], $sformatf(
          "channel %0d code increment %h, expected %h", c, rec_words[9], u_stub.tic_rate[c]));
    check(rec_words[10] == tic_seq_exp, "record TIC sequence");
    for (int w = 11; w < 16; w++) begin
      check(rec_words[w] == 0, "record tail not zero");
    end
  endtask

  // REGISTER ACCESS
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                            input longint at_sample = -1, output longint handshake_sample,
                            input int at_slot = -1);
    bit start_access;
    longint opened_before;
    @(negedge clk);
    while (!(reg_req_ready && (at_sample < 0 || longint'(now.sample) == at_sample) &&
             (at_slot < 0 || int'(now.slot) == at_slot))) begin
      if (at_sample >= 0 && longint'(now.sample) > at_sample) begin
        check(1'b0, $sformatf("access planned for sample %0d missed it", at_sample));
        at_sample = -1;
      end
      @(negedge clk);
    end
    u_stub.stale_channel = (addr[19:14] == 6'b00_0010) ? int'(addr[13:8]) : -1;
    start_access = write && addr[19:14] == 6'b00_0010 && addr[7:0] == 8'h28 && wdata[0] &&
                   int'(addr[13:8]) < Channels;
    if (start_access) begin
      opened_before = u_stub.start_open[addr[13:8]];
      u_stub.start_open[addr[13:8]] = u_stub.cycle;
    end
    reg_req_valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = addr;
    reg_req.wdata = wdata;
    reg_req.strb = strb;
    handshake_sample = longint'(now.sample);
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    forever begin
      @(negedge clk);
      reg_rsp_ready = ($urandom % 3) != 0;
      if (reg_rsp_valid && reg_rsp_ready) break;
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    if (start_access && error) u_stub.start_open[addr[13:8]] = opened_before;
    if ($test$plusargs("trace_regs")) begin
      $display("%0t reg %s %h data %h strb %h -> %h err %0d (sample %0d)", $time,
               write ? "W" : "R", addr, wdata, strb, rdata, error, handshake_sample);
    end
    @(posedge clk);
    #1;
    reg_rsp_ready = 1'b0;
  endtask

  task automatic reg_write(logic [19:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    longint handshake;
    reg_access(1'b1, addr, data, 4'hF, rdata, error, -1, handshake);
    check(error == expect_error, $sformatf(
          "write %h: error %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic reg_read(logic [19:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    longint handshake;
    reg_access(1'b0, addr, '0, 4'h0, data, error, -1, handshake);
    check(error == expect_error, $sformatf(
          "read %h: error %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic expect_read(logic [19:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "read %h = %h, expected %h", addr, data & mask, expected & mask));
  endtask

  function automatic logic [31:0] status_word(int c);
    return {11'd0, 4'b0, hw_exp[c], gen_exp[c], 8'd0};
  endfunction

  // Waits end a step after the clock edge, so that what follows never races
  // the design's flops
  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic wait_sample(longint target);
    while (longint'(now.sample) < target) @(posedge clk);
    #1;
  endtask

  // Pops the next engine command, waiting for it
  task automatic next_command(output svr_chcmd_t cmd, input string what);
    int waited = 0;
    while (corr_log.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    if (corr_log.size() == 0) begin
      check(1'b0, $sformatf("no engine command for %s", what));
      cmd = '0;
    end else begin
      cmd = corr_log.pop_front();
    end
  endtask

  task automatic expect_control(svr_cmd_op_e op, int c, byte unsigned gen, string what);
    svr_chcmd_t cmd;
    next_command(cmd, what);
    check(cmd.op == op && int'(cmd.channel) == c && cmd.gen == gen, $sformatf(
          "%s: got %s channel %0d gen %0d, expected %s channel %0d gen %0d",
          what,
          cmd.op.name(),
          cmd.channel,
          cmd.gen,
          op.name(),
          c,
          gen
          ));
    if (op inside {CmdStart, CmdArm, CmdStop}) begin
      pop_code_copy(cmd, what);
    end
  endtask

  // Starts and stops reach the code unit after the engine, arms before it
  task automatic pop_code_copy(svr_chcmd_t cmd, string what);
    int waited = 0;
    while (code_log.size() == 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    #1;
    check(code_log.size() > 0 && code_log[0] == cmd, $sformatf("%s: code unit copy", what));
    if (code_log.size() > 0) void'(code_log.pop_front());
  endtask

  task automatic next_reseed(output svr_reseed_t msg, input string what);
    int waited = 0;
    while (reseed_log.size() == 0 && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    #1;
    check(reseed_log.size() > 0, $sformatf("no reseed for %s", what));
    msg = (reseed_log.size() > 0) ? reseed_log.pop_front() : '0;
    reseed_clock = (reseed_clock_log.size() > 0) ? reseed_clock_log.pop_front() : -1;
  endtask

  task automatic expect_reseed(int c, byte unsigned gen, bit stop, bit hardware, string what);
    svr_reseed_t msg;
    next_reseed(msg, what);
    check(int'(msg.channel) == c && msg.gen == gen && msg.stop == stop && msg.hardware == hardware,
          $sformatf(
          "%s: reseed channel %0d gen %0d stop %0d hw %0d",
          what,
          msg.channel,
          msg.gen,
          msg.stop,
          msg.hardware
          ));
  endtask

  // CHANNEL SET-UP
  task automatic stage_channel(int c, int period, bit hardware, logic [15:0] moduli,
                               longint start_sample, int chip);
    reg_write(chan_addr(c, 'h00), {18'd0, 1'b0, 1'b0, 2'd0, 2'(c % 4), 2'd0, 6'(c)});
    reg_write(chan_addr(c, 'h04), 32'h0100_0000 + 32'(c) * 32'h0001_0003);
    reg_write(chan_addr(c, 'h08), 32'(period));
    reg_write(chan_addr(c, 'h0C), 32'h0800_0155);
    reg_write(chan_addr(c, 'h10), {22'd0, 2'(c), 2'd0, 2'(c + 1), 3'd0, hardware});
    reg_write(chan_addr(c, 'h14), {16'd0, moduli});
    reg_write(chan_addr(c, 'h18), start_sample[31:0]);
    reg_write(chan_addr(c, 'h1C), {16'd0, start_sample[47:32]});
    reg_write(chan_addr(c, 'h20), 32'(chip));
    reg_write(chan_addr(c, 'h24), 32'h8000_0000 + 32'(c));
    stage_moduli[c] = moduli;
  endtask

  // Writes CONTROL exactly in the sample given and returns the error
  task automatic control_at(int c, logic [2:0] bits, longint issue, output bit error);
    logic [31:0] rdata;
    longint handshake;
    reg_access(1'b1, chan_addr(c, 'h28), {29'd0, bits}, 4'hF, rdata, error, issue, handshake);
  endtask

  // Stages and starts a channel, then checks the commands and the reseed
  task automatic start_channel(int c, int period, bit hardware, logic [15:0] moduli, int chip,
                               int lead = 64, output longint start_sample);
    bit error;
    longint issue;
    issue = longint'(now.sample) + 40;
    start_sample = issue + lead;
    stage_channel(c, period, hardware, moduli, start_sample, chip);
    control_at(c, 3'b001, issue, error);
    check(!error, $sformatf("start of channel %0d refused", c));
    gen_exp[c]++;
    hw_exp[c] = hardware;
    expect_control(CmdStart, c, gen_exp[c], "start");
    expect_reseed(c, gen_exp[c], 1'b0, hardware, "start");
  endtask

  task automatic wait_first_epoch(int c);
    int seen = u_stub.chan[c].first_epochs;
    int waited = 0;
    while (u_stub.chan[c].first_epochs == seen && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(u_stub.chan[c].first_epochs != seen, $sformatf("channel %0d never ran", c));
    wait_clocks(20);
  endtask

  task automatic wait_commit(int c, int seen);
    int waited = 0;
    while (u_stub.chan[c].commits == seen && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(u_stub.chan[c].commits != seen, $sformatf("channel %0d never committed", c));
    #1;
  endtask

  // LOOP SLEWS AND SYNC
  task automatic send_slew(int c, byte unsigned gen, logic [SlewW-1:0] amount);
    @(negedge clk);
    slew_valid   = 1'b1;
    slew.channel = ChannelW'(c);
    slew.gen     = gen;
    slew.slew    = amount;
    while (!slew_ready) @(negedge clk);
    @(posedge clk);
    #1;
    slew_valid = 1'b0;
  endtask

  // Loop slews of the given channels, the first handshake at the end of the
  // given clock counted from reset
  task automatic slews_at(longint clock, int first, int second);
    @(negedge clk);
    while (3 * longint'(now.sample) + longint'(now.slot) < clock) @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      int c = (k % 2 == 0) ? first : second;
      send_slew(c, gen_exp[c], 44'(k + 1));
    end
  endtask

  // Drops the loop slews from the engine command log, once a command other
  // than a slew has been logged
  task automatic drop_logged_slews();
    svr_chcmd_t kept[$];
    int waited = 0;
    while (waited < 200) begin
      foreach (corr_log[k]) begin
        if (corr_log[k].op != CmdSlew) waited = 200;
      end
      @(posedge clk);
      waited++;
    end
    #1;
    foreach (corr_log[k]) begin
      if (corr_log[k].op != CmdSlew) kept.push_back(corr_log[k]);
    end
    corr_log = kept;
  endtask

  task automatic send_sync(int c, byte unsigned gen, logic [7:0] primary, bit bit_sync,
                           bit secondary_sync, input longint at_sample = -1, input int at_slot = 0);
    @(negedge clk);
    while (at_sample >= 0 && !(longint'(now.sample) == at_sample && int'(now.slot) == at_slot)) begin
      if (longint'(now.sample) > at_sample) begin
        check(1'b0, $sformatf("sync planned for sample %0d missed it", at_sample));
        break;
      end
      @(negedge clk);
    end
    sync_valid    = 1'b1;
    sync.channel  = ChannelW'(c);
    sync.gen      = gen;
    sync.primary  = primary;
    sync.bit_sync = bit_sync;
    sync.sec_sync = secondary_sync;
    // The stub does not follow a sync's count, so the dump counts of the
    // channel go unchecked until its next start
    u_stub.counts_synced[c] = 1'b1;
    while (!sync_ready) @(negedge clk);
    @(posedge clk);
    #1;
    sync_valid = 1'b0;
  endtask

  // The handshake goes in the clock given by sample and slot, if any, and the
  // answer must come the number of clocks given after it
  task automatic handoff(int c, longint lead, bit hardware, output svr_start_rsp_t answer,
                         output longint handshake, input longint at_sample = -1,
                         input int at_slot = 0, input int answer_delay = 5);
    int  waited = 0;
    time handshake_time;
    longint opened_before;
    @(negedge clk);
    while (!(start_ready && (at_sample < 0 || (longint'(now.sample) == at_sample &&
                                               int'(now.slot) == at_slot)))) begin
      if (at_sample >= 0 && longint'(now.sample) > at_sample) begin
        check(1'b0, $sformatf("handoff planned for sample %0d missed it", at_sample));
        at_sample = -1;
      end
      @(negedge clk);
    end
    handshake                  = longint'(now.sample);
    handoff_clock              = clock_index;
    opened_before              = u_stub.start_open[c];
    u_stub.start_open[c]       = u_stub.cycle;
    start_valid                = 1'b1;
    start_req                  = '0;
    start_req.channel          = ChannelW'(c);
    start_req.gen              = 8'hA5;
    start_req.words.code_slot  = 6'd9;
    start_req.words.modulation = ModSinBoc;
    start_req.words.carr_inc   = 32'hFFF0_1234;
    start_req.words.code_inc   = 32'h0000_0060;
    start_req.start_sample     = SampleW'(handshake + lead);
    start_req.start_chip       = ChipW'(17);
    start_req.start_frac       = 32'h1234_5678;
    start_req.loops.hardware   = hardware;
    start_req.loops.coef_set   = 2'd3;
    start_req.loops.lock_set   = 2'd1;
    @(posedge clk);
    handshake_time = $time;
    #1;
    start_valid = 1'b0;
    while (answer_log.size() == 0 && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    #1;
    check(answer_log.size() == 1, "handoff answered once");
    check(answer_time - handshake_time == answer_delay * ClockPeriod, $sformatf(
          "handoff answered %0t after its handshake, expected %0d clocks",
          answer_time - handshake_time, answer_delay));
    answer = (answer_log.size() > 0) ? answer_log.pop_front() : '0;
    if (!answer.accepted) u_stub.start_open[c] = opened_before;
  endtask

  // TESTS
  task automatic test_reset();
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      check(!reg_req_ready && !start_ready && !slew_ready && !sync_ready,
            "a port is ready in the first clocks after reset");
    end
    check(now.sample < 2, "sample counter does not start at zero after reset");
  endtask

  task automatic test_registers();
    logic [31:0] data;
    bit error;
    longint handshake;
    int probe[3] = '{0, 1, Channels - 1};
    logic [31:0] masks[11] = '{
        32'h0000_333F,
        '1,
        '1,
        32'h1FFF_1FFF,
        32'h0000_0331,
        32'h0000_FFFF,
        '1,
        32'h0000_FFFF,
        32'h0000_3FFF,
        '1,
        32'h0000_00FF
    };
    int offsets[11] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h34};
    $display("registers");

    // Stage registers read back through their field masks
    foreach (probe[p]) begin
      logic [31:0] written[11];
      for (int r = 0; r < 11; r++) begin
        written[r] = $urandom;
        reg_write(chan_addr(probe[p], offsets[r]), written[r]);
      end
      for (int r = 0; r < 11; r++) begin
        expect_read(chan_addr(probe[p], offsets[r]), written[r] & masks[r]);
      end
      for (int r = 0; r < 11; r++) begin
        logic [31:0] update = $urandom;
        logic [ 3:0] strb = 4'($urandom);
        logic [31:0] merged = written[r];
        for (int lane = 0; lane < 4; lane++) begin
          if (strb[lane]) merged[lane*8+:8] = update[lane*8+:8];
        end
        reg_access(1'b1, chan_addr(probe[p], offsets[r]), update, strb, data, error, -1, handshake);
        check(!error, "byte-strobed stage write");
        expect_read(chan_addr(probe[p], offsets[r]), merged & masks[r]);
      end
      expect_read(chan_addr(probe[p], 'h2C), 32'd0);
      expect_read(chan_addr(probe[p], 'h40), 32'd0);
      expect_read(chan_addr(probe[p], 'h44), 32'd0);
    end

    // Unlisted addresses
    reg_read(chan_addr(0, 'h48), data, 1'b1);
    reg_write(chan_addr(2, 'h7C), 32'h1, 1'b1);
    reg_read(TimebaseBase + 20'h020, data, 1'b1);
    reg_write(TimebaseBase + 20'h024, 32'h1, 1'b1);
    reg_read(TimebaseBase + 20'h02C, data, 1'b1);
    reg_read(TimebaseBase + 20'h040, data, 1'b1);
    expect_read(TimebaseBase + 20'h028, 32'd0);
    reg_write(TimebaseBase + 20'h028, 32'hFFFF_FFFF);
    expect_read(TimebaseBase + 20'h028, 32'd0);
    reg_write(TimebaseBase + 20'h800, 32'h1, 1'b1);
    reg_read(20'h0_0000, data, 1'b1);

    // Read-only and write-only registers
    reg_write(chan_addr(1, 'h2C), 32'hFFFF_FFFF);
    expect_read(chan_addr(1, 'h2C), 32'd0);
    expect_read(chan_addr(1, 'h28), 32'd0);
    reg_write(chan_addr(1, 'h28), 32'd0);
    reg_write(chan_addr(1, 'h28), 32'd3, 1'b1);
    reg_write(chan_addr(1, 'h28), 32'd6, 1'b1);
    expect_read(chan_addr(1, 'h2C), 32'd0);

    // Timebase block
    expect_read(TimebaseBase + 20'h008, 32'd32736);
    reg_write(TimebaseBase + 20'h008, 32'd1023, 1'b1);
    expect_read(TimebaseBase + 20'h008, 32'd32736);
    reg_access(1'b1, TimebaseBase + 20'h008, 32'h0000_0300, 4'b0010, data, error, -1, handshake);
    check(error, "byte write that leaves TIC_PERIOD below the minimum");
    reg_write(TimebaseBase + 20'h008, 32'd1024);
    expect_read(TimebaseBase + 20'h008, 32'd1024);
    reg_access(1'b1, TimebaseBase + 20'h008, 32'h0000_0800, 4'b0010, data, error, -1, handshake);
    check(!error, "byte write of TIC_PERIOD");
    expect_read(TimebaseBase + 20'h008, 32'd2048);
    expect_read(TimebaseBase + 20'h00C, 32'd0);
    expect_read(TimebaseBase + 20'h010, 32'd0);
    reg_write(TimebaseBase + 20'h014, 32'hFFFF_FFFF);
    reg_write(TimebaseBase + 20'h018, 32'hFFFF_FFFF);
    expect_read(TimebaseBase + 20'h014, 32'((64'(1) << Channels) - 1));
    expect_read(TimebaseBase + 20'h018, 32'(((64'(1) << Channels) - 1) >> 32));
    reg_access(1'b1, TimebaseBase + 20'h014, 32'h0, 4'b0001, data, error, -1, handshake);
    expect_read(TimebaseBase + 20'h014, 32'((64'(1) << Channels) - 1) & 32'hFFFF_FF00);
    reg_write(TimebaseBase + 20'h014, 32'h0);
    reg_write(TimebaseBase + 20'h018, 32'h0);
    expect_read(TimebaseBase + 20'h01C, 32'd0);

    // Sample counter, high half latched by the low read
    reg_access(1'b0, TimebaseBase + 20'h000, '0, 4'h0, data, error, -1, handshake);
    check(!error && data == handshake[31:0], $sformatf(
          "SAMPLE_LO %0d, handshake sample %0d", data, handshake));
    expect_read(TimebaseBase + 20'h004, 32'(handshake >> 32));
  endtask

  // The first TIC after an enable, with the enabling write in each slot
  task automatic test_tic_enable();
    logic [31:0] data;
    bit error;
    longint handshake;
    $display("TIC enable in each slot");
    reg_write(TimebaseBase + 20'h014, 32'h0);
    reg_write(TimebaseBase + 20'h018, 32'h0);
    reg_write(TimebaseBase + 20'h008, 32'd1024);
    meas_en_exp = '0;
    for (int k = 0; k < 6; k++) begin
      int waited = 0;
      int seen = tics_checked;
      reg_access(1'b1, TimebaseBase + 20'h00C, 32'h1, 4'hF, data, error, -1, handshake, k % 3);
      tic_next    = handshake + 1024;
      tic_period  = 1024;
      tic_seq_exp = 0;
      tic_check   = 1'b1;
      while (tics_checked < seen + 2 && waited < 10000) begin
        @(posedge clk);
        waited++;
      end
      #1;
      check(tics_checked == seen + 2, "no TIC after an enable");
      reg_write(TimebaseBase + 20'h00C, 32'h0);
      tic_check = 1'b0;
      expect_read(TimebaseBase + 20'h010, 32'd2);
    end
  endtask

  task automatic test_start_and_arm();
    int c = (Channels > 4) ? 4 : 1;
    bit error;
    logic [31:0] data;
    longint issue;
    longint start_sample;
    int commits;
    $display("start, arm, stop");

    // A start one sample short of the lead is refused and changes nothing
    issue = longint'(now.sample) + 40;
    stage_channel(c, 90, 1'b0, 16'h3214, issue + 63, 5);
    control_at(c, 3'b001, issue, error);
    check(error, "late start accepted");
    wait_clocks(30);
    check(corr_log.size() == 0 && code_log.size() == 0 && reseed_log.size() == 0,
          "late start sent something");
    expect_read(chan_addr(c, 'h2C), status_word(c));

    // A start exactly StartLead samples ahead is accepted
    issue = longint'(now.sample) + 40;
    stage_channel(c, 90, 1'b0, 16'h3214, issue + 64, 5);
    control_at(c, 3'b001, issue, error);
    check(!error, "start on the lead boundary refused");
    gen_exp[c]++;
    hw_exp[c] = 1'b0;
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5);
    expect_control(CmdStart, c, gen_exp[c], "start on the boundary");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "start on the boundary");
    start_sample = issue + 64;
    reg_write(chan_addr(c, 'h28), 32'h2, 1'b1);  // arm while the start is pending
    wait_first_epoch(c);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1);
    expect_read(chan_addr(c, 'h40), 32'd0);

    // Arm, then a second arm while the first is pending
    reg_write(chan_addr(c, 'h08), 32'd70);
    reg_write(chan_addr(c, 'h14), 32'h0000_0502);
    stage_moduli[c] = 16'h0502;
    commits = u_stub.chan[c].commits;
    hold_reseed = 1'b1;
    reg_write(chan_addr(c, 'h28), 32'h2);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h3);
    reg_write(chan_addr(c, 'h28), 32'h2, 1'b1);
    expect_control(CmdArm, c, gen_exp[c] + 1, "arm");
    wait_commit(c, commits);
    wait_clocks(20);
    gen_exp[c]++;
    // The commit has taken effect in the engine but not yet in the loops
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h3);
    reg_write(chan_addr(c, 'h28), 32'h2, 1'b1);
    hold_reseed = 1'b0;
    expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "commit");
    wait_clocks(5);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1);

    // Stop, then an arm of the stopped channel
    reg_write(chan_addr(c, 'h28), 32'h4);
    gen_exp[c]++;
    expect_control(CmdStop, c, gen_exp[c], "stop");
    expect_reseed(c, gen_exp[c], 1'b1, 1'b0, "stop");
    expect_read(chan_addr(c, 'h2C), status_word(c));
    reg_write(chan_addr(c, 'h28), 32'h2, 1'b1);
    wait_clocks(30);
    check(corr_log.size() == 0 && reseed_log.size() == 0, "refused arm sent something");
  endtask

  task automatic test_slews_and_immediates();
    int software = 0;
    int hardware_channel = (Channels > 1) ? 1 : 0;
    int others = (Channels > 2) ? 2 : 0;
    longint handshake;
    logic [31:0] drops_before;
    logic [31:0] data;
    bit error;
    int sent = 0;
    int stale = 0;
    svr_chcmd_t cmd;
    svr_slew_req_t expected[$];
    $display("slews and immediate writes");

    start_channel(software, 120, 1'b0, 16'h0A14, 3, 64, handshake);
    if (hardware_channel != software)
      start_channel(hardware_channel, 150, 1'b1, 16'h0A14, 3, 64, handshake);
    wait_first_epoch(software);
    wait_first_epoch(hardware_channel);
    reg_read(TimebaseBase + 20'h01C, drops_before);

    // Loop slews, some of them stale
    for (int k = 0; k < 60; k++) begin
      int c = (k % 3 == 0) ? software : (k % 3 == 1) ? hardware_channel : others;
      bit current = ($urandom % 3) != 0;
      byte unsigned gen = current ? gen_exp[c] : byte'(gen_exp[c] + 1 + $urandom % 200);
      logic [SlewW-1:0] amount = {$urandom, 12'($urandom)};
      svr_slew_req_t request;
      send_slew(c, gen, amount);
      request.channel = ChannelW'(c);
      request.gen = gen;
      request.slew = amount;
      if (current) expected.push_back(request);
      else stale++;
      sent++;
    end
    wait_clocks(100);
    check(corr_log.size() == expected.size(), $sformatf(
          "%0d loop slews forwarded, expected %0d", corr_log.size(), expected.size()));
    while (corr_log.size() > 0 && expected.size() > 0) begin
      svr_slew_req_t want = expected.pop_front();
      cmd = corr_log.pop_front();
      check(
          cmd.op == CmdSlew && cmd.channel == want.channel && cmd.gen == want.gen &&
            cmd.slew == want.slew,
          "loop slew forwarded with the wrong fields");
    end
    corr_log.delete();
    expect_read(TimebaseBase + 20'h01C, drops_before + 32'(stale));

    // Host slew with the current generation, then a stale one
    reg_write(chan_addr(software, 'h34), 32'(gen_exp[software]));
    reg_write(chan_addr(software, 'h30), 32'hFFF8_0000);
    next_command(cmd, "host slew");
    check(cmd.op == CmdSlew && cmd.gen == gen_exp[software] && cmd.slew == {32'hFFF8_0000, 12'd0},
          "host slew scaled to 2^-32 chip");
    stale = stale_pulses;
    reg_write(chan_addr(software, 'h34), 32'(gen_exp[software] - 1));
    reg_write(chan_addr(software, 'h30), 32'h0000_1000, 1'b1);
    expect_read(chan_addr(software, 'h44), 32'h4);
    check(stale_pulses == stale + 1, "stale host slew raised no event");
    reg_access(1'b1, chan_addr(software, 'h44), 32'h4, 4'b0010, data, error, -1, handshake);
    expect_read(chan_addr(software, 'h44), 32'h4);
    reg_write(chan_addr(software, 'h44), 32'h4);
    expect_read(chan_addr(software, 'h44), 32'h0);

    // Immediate writes: current, stale, and on a hardware-loop channel
    reg_write(chan_addr(software, 'h34), 32'(gen_exp[software]));
    reg_write(chan_addr(software, 'h38), 32'h1357_9BDF);
    next_command(cmd, "immediate carrier");
    check(
        cmd.op == CmdImmCarr && cmd.words.carr_inc == 32'h1357_9BDF && cmd.gen == gen_exp[software],
        "immediate carrier command");
    reg_write(chan_addr(software, 'h3C), 32'h0000_0077);
    next_command(cmd, "immediate rate");
    check(cmd.op == CmdImmCode && cmd.words.code_inc == 32'h0000_0077, "immediate rate command");
    reg_write(chan_addr(software, 'h34), 32'(gen_exp[software] + 3));
    reg_write(chan_addr(software, 'h38), 32'h1, 1'b1);
    expect_read(chan_addr(software, 'h44), 32'h4);
    reg_write(chan_addr(software, 'h44), 32'h4);
    if (hardware_channel != software) begin
      reg_write(chan_addr(hardware_channel, 'h34), 32'(gen_exp[hardware_channel]));
      reg_write(chan_addr(hardware_channel, 'h38), 32'h1, 1'b1);
      reg_write(chan_addr(hardware_channel, 'h3C), 32'h1, 1'b1);
      expect_read(chan_addr(hardware_channel, 'h44), 32'h0);
      expect_read(chan_addr(hardware_channel, 'h2C), status_word(hardware_channel) | 32'h1,
                  32'h0001_FFFF);
    end
    wait_clocks(30);
    check(corr_log.size() == 0, "refused writes sent commands");
  endtask

  task automatic test_sync_and_lock();
    int c = (Channels > 4) ? 4 : 1;  // stopped, so no epoch moves the count
    $display("sync and lock status");
    lock_status[c] = 4'b0011;
    expect_read(chan_addr(c, 'h2C), 32'h0006_0000, 32'h001E_0000);
    lock_status[c] = 4'b0000;
    send_sync(c, byte'(gen_exp[c] + 1), 8'd7, 1'b1, 1'b1);
    expect_read(chan_addr(c, 'h2C), 32'h0, 32'h001E_0000);
    send_sync(c, gen_exp[c], 8'd9, 1'b1, 1'b0);
    expect_read(chan_addr(c, 'h40), 32'h0000_0009, 32'h0000_00FF);
    expect_read(chan_addr(c, 'h2C), 32'h0008_0000, 32'h001E_0000);
    lock_status[c] = 4'b1000;
    expect_read(chan_addr(c, 'h2C), 32'h0018_0000, 32'h001E_0000);
    lock_status[c] = 4'b0000;
  endtask

  task automatic test_handoff();
    int c = (Channels > 5) ? 5 : 2;
    svr_start_rsp_t answer;
    longint handshake;
    svr_chcmd_t cmd;
    $display("handoff starts");

    handoff(c, 63, 1'b1, answer, handshake);
    check(!answer.accepted && answer.now == SampleW'(handshake) && answer.gen == gen_exp[c],
          $sformatf(
          "late handoff answered accepted %0d now %0d (sent %0d) gen %0d",
          answer.accepted,
          answer.now,
          handshake,
          answer.gen
          ));
    wait_clocks(20);
    check(corr_log.size() == 0 && reseed_log.size() == 0, "late handoff sent something");

    reg_write(chan_addr(c, 'h14), 32'h0000_0019);
    stage_moduli[c] = 16'h0019;
    handoff(c, 64, 1'b1, answer, handshake);
    gen_exp[c]++;
    hw_exp[c] = 1'b1;
    check(answer.accepted && answer.now == SampleW'(handshake) && answer.gen == gen_exp[c],
          $sformatf(
          "handoff on the boundary answered accepted %0d gen %0d", answer.accepted, answer.gen));
    next_command(cmd, "handoff");
    check(
        cmd.op == CmdStart && cmd.gen == gen_exp[c] && cmd.start_sample == SampleW'(handshake + 64)
          && cmd.start_chip == 17 && cmd.words.carr_inc == 32'hFFF0_1234,
        "handoff command");
    pop_code_copy(cmd, "handoff");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b1, "handoff");
    wait_first_epoch(c);

    // A handoff onto a channel with a commit pending cancels the commit
    reg_write(chan_addr(c, 'h08), 32'd300);
    reg_write(chan_addr(c, 'h28), 32'h2);
    expect_control(CmdArm, c, gen_exp[c] + 1, "arm before handoff");
    handoff(c, 200, 1'b1, answer, handshake);
    gen_exp[c]++;
    check(answer.accepted && answer.gen == gen_exp[c], "handoff over a pending commit");
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5, 32'h0001_FFFF);
    next_command(cmd, "handoff over a commit");
    pop_code_copy(cmd, "handoff over a commit");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b1, "handoff over a commit");
    wait_first_epoch(c);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1, 32'h0001_FFFF);
  endtask

  // Starts every channel, aligns a few epochs to the TIC and checks records
  task automatic test_tic_records(int tics);
    bit error;
    logic [31:0] data;
    longint first_tic;
    longint period = 4096;
    $display("TIC and measurement records");

    // Enable the TIC first so that the TIC samples are known
    start_checked_tics(period, 64'h0000_FFFF_FFFF_FFFF, first_tic);

    // Channels 0 to 5 have a 64-sample code with their epochs at the TIC
    // sample or a sample or two from it. The rest run at random.
    for (int c = 0; c < Channels; c++) begin
      longint issue = longint'(now.sample) + 40;
      longint start = issue + 64 + 30;
      int code_period = (c < 6) ? 64 : 64 + int'($urandom % 200);
      int chip = int'($urandom % code_period);
      int offset = (c == 0) ? 0 : (c == 1 || c == 5) ? -1 : (c == 2) ? 1 : -2;
      bit hardware = c % 2;
      if (c < 6) begin
        // First epoch at start + period - chip, congruent to the TIC + offset
        longint target = first_tic + offset;
        chip = int'((start + code_period - target) % code_period);
      end
      stage_channel(c, code_period, hardware, {8'(2 + c % 5), 8'(3 + c % 17)}, start, chip);
      control_at(c, 3'b001, issue, error);
      check(!error, $sformatf("start of channel %0d refused", c));
      gen_exp[c]++;
      hw_exp[c] = hardware;
    end
    check(longint'(now.sample) < first_tic - 100, "set-up ran past the first TIC");

    for (int k = 0; k < tics; k++) begin
      int waited = 0;
      longint target = tic_next;
      // Traffic between TICs: loop slews, a commit and a sync
      for (int s = 0; s < 20; s++) begin
        int c = int'($urandom % Channels);
        send_slew(c, ($urandom % 4 == 0) ? byte'(gen_exp[c] - 1) : gen_exp[c], 44'($urandom));
      end
      if (k == 1) begin
        // Immediate writes on a software-loop channel show in the next record
        int c = (Channels > 6) ? 6 : 0;
        reg_write(chan_addr(c, 'h34), 32'(gen_exp[c]));
        reg_write(chan_addr(c, 'h38), $urandom);
        reg_write(chan_addr(c, 'h3C), $urandom);
      end
      if (k == 2) begin
        int c = 3 % Channels;
        reg_write(chan_addr(c, 'h08), 32'd111);
        reg_write(chan_addr(c, 'h14), 32'h0000_0307);
        stage_moduli[c] = 16'h0307;
        reg_read(chan_addr(c, 'h2C), data);
        if (data[2:0] == 3'b001) begin
          reg_write(chan_addr(c, 'h28), 32'h2);
          gen_exp[c]++;
        end
      end
      if (k == 3 && Channels > 6) begin
        reg_write(TimebaseBase + 20'h014, 32'hAAAA_5555);
        meas_en_exp = Channels'(64'h0000_FFFF_AAAA_5555);
      end
      while (longint'(now.sample) < target + period / 2 && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      for (int c = 0; c < 6 && c < Channels; c++) begin
        if (u_stub.tic_epoch[c] != 0) epoch_hits++;
      end
    end
    check(tic_pending == '0, "records of the last TIC missing");
    reg_write(TimebaseBase + 20'h00C, 32'h0);
    tic_check = 1'b0;
    expect_read(TimebaseBase + 20'h010, 32'(tics));
  endtask

  // Sample in which the stub will next see an epoch of channel c, at or after
  // the sample given. Called at a negative edge.
  function automatic longint next_epoch(int c, longint earliest);
    longint last = longint'(now.sample) - ((int'(now.slot) > c % SlotsPerSample) ? 0 : 1);
    longint epoch = last + longint'(u_stub.chan[c].period - u_stub.chan[c].phase);
    // A channel whose start never reached the stub has no period, and the loop
    // below would spin without time passing, out of reach of the watchdog
    if (u_stub.chan[c].period <= 0) $fatal(1, "channel %0d has no epoch period", c);
    while (epoch < earliest) epoch += longint'(u_stub.chan[c].period);
    return epoch;
  endfunction

  // Events of a channel's previous use that arrive after a start is accepted
  task automatic test_start_fence();
    int c = Channels - 1;
    bit error;
    longint issue;
    longint handshake;
    longint epoch;
    longint arm_at;
    int commits;
    $display("start fence");
    start_channel(c, 16, 1'b0, 16'h0203, 0, 64, handshake);
    wait_first_epoch(c);
    for (int k = 0; k < 3; k++) begin
      // An epoch of the old use one sample after the acceptance
      @(negedge clk);
      issue = next_epoch(c, longint'(now.sample) + 40) - 1;
      stage_channel(c, 16, 1'b0, 16'h0203, issue + 64 + 5, 0);
      control_at(c, 3'b001, issue, error);
      check(!error, "restart refused");
      gen_exp[c]++;
      expect_read(chan_addr(c, 'h40), 32'd0);
      expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5, 32'h0001_FFFF);
      expect_control(CmdStart, c, gen_exp[c], "restart");
      expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "restart");
      wait_first_epoch(c);
      expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1, 32'h0001_FFFF);
    end

    // A commit the engine makes after the start is accepted but before the
    // start reaches it. The arm goes 26 samples ahead of an epoch, so the
    // commit falls on that epoch, and the engines are held until it has.
    @(negedge clk);
    epoch  = next_epoch(c, longint'(now.sample) + 64);
    arm_at = epoch - 26;
    issue  = arm_at + 10;
    stage_channel(c, 16, 1'b0, 16'h0203, issue + 70, 0);
    commits = u_stub.chan[c].commits;
    control_at(c, 3'b010, arm_at, error);
    check(!error, "arm before the restart refused");
    expect_control(CmdArm, c, gen_exp[c] + 1, "arm before restart");
    hold_engines = 1'b1;
    fork
      begin
        control_at(c, 3'b001, issue, error);
        check(!error, "restart over a commit refused");
      end
      begin
        wait_commit(c, commits);
        wait_clocks(12);
        hold_engines = 1'b0;
      end
    join
    gen_exp[c]++;
    check(u_stub.chan[c].commits == commits + 1, "the engine made no commit before the restart");
    wait_clocks(20);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5, 32'h0001_FFFF);
    expect_control(CmdStart, c, gen_exp[c], "restart over a commit");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "restart over a commit");
    wait_first_epoch(c);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1, 32'h0001_FFFF);
    expect_read(chan_addr(c, 'h40), 32'd0);
  endtask

  // Loop slews that become stale while they wait for the engine
  task automatic test_stale_in_queue();
    int c = 0;
    logic [31:0] drops_start;
    logic [31:0] after;
    svr_chcmd_t cmd;
    $display("stale slews in the queue");
    reg_read(TimebaseBase + 20'h01C, drops_start);
    hold_engines = 1'b1;
    for (int k = 0; k < 5; k++) begin
      send_slew(c, gen_exp[c], 44'(k + 1));
    end
    fork
      begin
        reg_write(chan_addr(c, 'h28), 32'h4);
      end
      begin
        wait_clocks(40);
        hold_engines = 1'b0;
      end
    join
    gen_exp[c]++;
    wait_clocks(50);
    next_command(cmd, "slew held in the output");
    check(cmd.op == CmdSlew && cmd.slew == 44'd1, "first held slew");
    expect_control(CmdStop, c, gen_exp[c], "stop ahead of queued slews");
    check(corr_log.size() == 0, "stale queued slews reached the engine");
    reg_read(TimebaseBase + 20'h01C, after);
    check(after == drops_start + 4, $sformatf(
          "%0d queued slews dropped, expected 4", after - drops_start));
    expect_reseed(c, gen_exp[c], 1'b1, hw_exp[c], "stop");
  endtask

  // Reset in the middle of a TIC drain with slews in flight
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    bit error;
    longint handshake;
    int waited = 0;
    $display("reset in traffic");
    reg_write(TimebaseBase + 20'h008, 32'd1024);
    reg_write(TimebaseBase + 20'h014, 32'hFFFF_FFFF);
    reg_write(TimebaseBase + 20'h00C, 32'h1);
    while (!rec_valid && waited < 10000) begin
      @(posedge clk);
      waited++;
    end
    check(rec_valid, "no record to interrupt");
    fork
      send_slew(0, gen_exp[0], 44'd5);
    join_none
    wait_clocks(3);
    #1 rst_n = 1'b0;
    wait_clocks(3);
    disable fork;
    slew_valid = 1'b0;
    check(
        !rec_valid && !corr_cmd_valid && !code_cmd_valid && !reseed_valid && !reg_rsp_valid &&
          !start_rsp_valid,
        "an output is valid in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    foreach (gen_exp[c]) begin
      gen_exp[c] = 0;
      hw_exp[c]  = 0;
    end
    test_reset();
    // The first access goes in the first clock the port is ready
    reg_access(1'b0, TimebaseBase + 20'h00C, '0, 4'h0, data, error, -1, handshake);
    check(!error && data == 0, "TIC_CTRL after reset");
    expect_read(chan_addr(0, 'h2C), 32'd0);
    expect_read(TimebaseBase + 20'h008, 32'd32736);
    expect_read(TimebaseBase + 20'h01C, 32'd0);
    wait_clocks(100);
    check(!rec_valid && !corr_cmd_valid && !reseed_valid, "traffic after reset");
  endtask

  // A second start while the first still waits for its sample replaces it
  task automatic test_second_start();
    int c = (Channels > 7) ? 7 : 1;
    longint first_sample;
    longint second_sample;
    int epochs;
    $display("second start while a start waits");
    start_channel(c, 40, 1'b0, 16'h0305, 3, 3000, first_sample);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5, 32'h0001_FFFF);
    start_channel(c, 24, 1'b0, 16'h0305, 5, 200, second_sample);
    check(second_sample < first_sample, "second start not ahead of the first");
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5, 32'h0001_FFFF);
    check(u_stub.chan[c].start_sample == second_sample && u_stub.chan[c].period == 24,
          "the engine does not wait for the second start");
    epochs = u_stub.chan[c].first_epochs;
    wait_first_epoch(c);
    check(u_stub.chan[c].first_epochs == epochs + 1, "second start gave no first epoch");
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1, 32'h0001_FFFF);
    expect_read(chan_addr(c, 'h40), 32'd0);
    wait_sample(first_sample + 10);
    check(u_stub.chan[c].first_epochs == epochs + 1 && u_stub.chan[c].period == 24,
          "the first start loaded the channel");
  endtask

  // The record port stalls across the next TIC at the shortest period. The
  // records of the cut TIC that are not sent are reported on rec_drop_o, so
  // each TIC's records are sent or counted exactly once.
  task automatic test_tic_busy();
    logic [31:0] data;
    bit error;
    longint handshake;
    int cut = 0;
    int waited = 0;
    $display("TIC that finds the collector busy");
    reg_write(TimebaseBase + 20'h008, 32'd1024);
    reg_write(TimebaseBase + 20'h014, 32'hFFFF_FFFF);
    reg_write(TimebaseBase + 20'h018, 32'h0000_FFFF);
    meas_en_exp = '1;
    busy_seq    = 0;
    busy_mode   = 1'b1;
    reg_access(1'b1, TimebaseBase + 20'h00C, 32'h1, 4'hF, data, error, -1, handshake);

    // TIC 1 drains. TIC 2 stalls after its first records and the stall
    // lasts past TIC 3, whose records then drain, like those of TIC 4.
    while (busy_seq < 2 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    while (!(rec_valid && rec_ready) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_clocks(Channels > 3 ? 9 : 2);
    rec_hold = 1'b1;
    while (busy_seq < 3 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_clocks(100);
    rec_hold = 1'b0;
    while (busy_seq < 5 && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    reg_write(TimebaseBase + 20'h00C, 32'h0);
    wait_clocks(1000);
    busy_mode = 1'b0;
    check(waited < 40000, "TICs of the busy test did not come");
    for (int unsigned seq = 1; seq <= 4; seq++) begin
      check(busy_received.exists(seq) && busy_enabled[seq] == busy_received[seq] + busy_dropped[seq],
            $sformatf("TIC %0d: %0d records enabled, %0d sent, %0d reported dropped", seq,
                      busy_enabled[seq], busy_received[seq], busy_dropped[seq]));
      cut += busy_dropped[seq];
    end
    check(cut > 0, "no record of the stalled TIC was dropped");
    $display("busy TIC: %0d records cut short and reported", cut);
    reg_write(TimebaseBase + 20'h014, 32'h0);
    reg_write(TimebaseBase + 20'h018, 32'h0);
    meas_en_exp = '0;
  endtask

  // Overruns and saturations set their FLAGS bits, overruns are counted, and
  // every dump read is answered with the dump's counts and stale flag.
  task automatic test_flags();
    logic [31:0] overruns_read;
    logic [31:0] data;
    bit error;
    longint handshake;
    int overruns_before;
    int flagged = 0;
    $display("overrun and saturation flags");

    // The stub counts an overrun when it makes the event, several clocks
    // before the unit counts it, so both counts are taken with reads so
    // quick that no overrun can be in flight.
    u_stub.read_delay_max = 2;
    wait_clocks(1500);
    reg_read(TimebaseBase + 20'h028, overruns_read);
    overruns_before = u_stub.overruns;
    for (int c = 0; c < Channels; c++) begin
      reg_write(chan_addr(c, 'h44), 32'h7);
      u_stub.chan[c].overrun   = 1'b0;
      u_stub.chan[c].saturated = 1'b0;
    end
    u_stub.make_faults    = 1'b1;
    u_stub.read_delay_max = 400;
    wait_clocks(6000);
    u_stub.make_faults    = 1'b0;
    u_stub.read_delay_max = 2;
    wait_clocks(1500);
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] expected = {30'd0, u_stub.chan[c].saturated, u_stub.chan[c].overrun};
      expect_read(chan_addr(c, 'h44), expected, 32'h3);
      if (expected != 0) flagged++;
    end
    expect_read(TimebaseBase + 20'h028, overruns_read + 32'(u_stub.overruns - overruns_before));
    check(u_stub.overruns > overruns_before, "no overrun in the flag test");
    $display("flags: %0d overruns, %0d channels flagged, %0d dump reads answered, %0d dumps in the clocks after a read",
             u_stub.overruns - overruns_before, flagged, u_stub.info_checks, u_stub.quick_dumps);

    // Write one to clear, bit by bit, and only with byte strobe 0
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] expected = {30'd0, u_stub.chan[c].saturated, u_stub.chan[c].overrun};
      reg_access(1'b1, chan_addr(c, 'h44), 32'h3, 4'b1110, data, error, -1, handshake);
      expect_read(chan_addr(c, 'h44), expected, 32'h3);
      reg_write(chan_addr(c, 'h44), 32'h1);
      expect_read(chan_addr(c, 'h44), expected & 32'h2, 32'h3);
      reg_write(chan_addr(c, 'h44), 32'h2);
      expect_read(chan_addr(c, 'h44), 32'h0, 32'h3);
    end
    u_stub.read_delay_max = 40;
  endtask

  // A start is refused while an earlier start of the channel waits for a
  // sample inside the new start's lead. Once that sample has passed, or the
  // channel was stopped, a start is taken again.
  task automatic test_start_window();
    int c = (Channels > 8) ? 8 : 2;
    bit error;
    longint first_sample;
    longint waiting;
    longint issue;
    longint handshake;
    svr_start_rsp_t answer;
    $display("start while an earlier start waits inside the lead");
    start_channel(c, 40, 1'b0, 16'h0305, 3, 600, first_sample);

    // On the lead boundary of the waiting start the new one replaces it
    issue   = first_sample - 64;
    waiting = issue + 300;
    stage_channel(c, 3000, 1'b0, 16'h0305, waiting, 10);
    control_at(c, 3'b001, issue, error);
    check(!error, "start with the waiting start on its lead boundary refused");
    gen_exp[c]++;
    expect_control(CmdStart, c, gen_exp[c], "start over a waiting start");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "start over a waiting start");

    // One sample inside it a host start and a handoff are refused
    stage_channel(c, 40, 1'b0, 16'h0305, waiting + 200, 3);
    control_at(c, 3'b001, waiting - 63, error);
    check(error, "start accepted with a start waiting 63 samples ahead");
    handoff(c, 100, 1'b0, answer, handshake, waiting - 20, 2);
    check(!answer.accepted && answer.gen == gen_exp[c],
          "handoff accepted with a start waiting 20 samples ahead");
    wait_clocks(30);
    check(corr_log.size() == 0 && code_log.size() == 0 && reseed_log.size() == 0,
          "refused start sent something");
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h5, 32'h0001_FFFF);

    // The waiting start has loaded and runs its dry run
    control_at(c, 3'b001, waiting + 5, error);
    check(!error, "start refused in the dry run of the last start");
    gen_exp[c]++;
    expect_control(CmdStart, c, gen_exp[c], "start in a dry run");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "start in a dry run");

    // A stopped start does not wait
    reg_write(chan_addr(c, 'h28), 32'h4);
    gen_exp[c]++;
    expect_control(CmdStop, c, gen_exp[c], "stop of a waiting start");
    expect_reseed(c, gen_exp[c], 1'b1, 1'b0, "stop of a waiting start");
    issue = waiting + 200 - 30;
    reg_write(chan_addr(c, 'h18), 32'(issue + 100));
    reg_write(chan_addr(c, 'h1C), 32'((issue + 100) >> 32));
    control_at(c, 3'b001, issue, error);
    check(!error, "start refused behind a stopped start");
    gen_exp[c]++;
    expect_control(CmdStart, c, gen_exp[c], "start behind a stopped start");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "start behind a stopped start");
    wait_first_epoch(c);
    expect_read(chan_addr(c, 'h2C), status_word(c) | 32'h1, 32'h0001_FFFF);
  endtask

  // With reseed_ready_i high a commit's reseed completes its handshake in the
  // fourth clock after its engine event and a start's in the third after it
  // is applied. A stop applied in the clock in which the arbiter picks the
  // channel's reseed goes out in that same message.
  task automatic test_reseed_clock();
    int c = (Channels > 10) ? 10 : 1;
    int commits;
    longint start_sample;
    longint handshake;
    svr_start_rsp_t answer;
    svr_chcmd_t cmd;
    $display("reseed handshake clocks");
    reseed_always = 1'b1;
    start_channel(c, 20, 1'b1, 16'h0000, 3, 64, start_sample);
    wait_first_epoch(c);

    // Commit
    reg_write(chan_addr(c, 'h08), 32'd24);
    commits = u_stub.chan[c].commits;
    reg_write(chan_addr(c, 'h28), 32'h2);
    expect_control(CmdArm, c, gen_exp[c] + 1, "arm");
    wait_commit(c, commits);
    gen_exp[c]++;
    expect_reseed(c, gen_exp[c], 1'b0, 1'b1, "commit");
    check(reseed_clock == commit_event_clock[c] + 4, $sformatf(
          "commit reseed %0d clocks after its engine event, expected 4",
          reseed_clock - commit_event_clock[c]));

    // Handoff start, applied four clocks after its handshake
    handoff(c, 100, 1'b1, answer, handshake);
    gen_exp[c]++;
    check(answer.accepted, "handoff refused");
    next_command(cmd, "handoff");
    pop_code_copy(cmd, "handoff");
    expect_reseed(c, gen_exp[c], 1'b0, 1'b1, "handoff");
    check(reseed_clock == handoff_clock + 7, $sformatf(
          "handoff reseed %0d clocks after its handshake, expected 7",
          reseed_clock - handoff_clock));
    wait_first_epoch(c);

    // Stop in the clock of the commit's pick
    reg_write(chan_addr(c, 'h08), 32'd28);
    commits = u_stub.chan[c].commits;
    reg_write(chan_addr(c, 'h28), 32'h2);
    expect_control(CmdArm, c, gen_exp[c] + 1, "arm before the stop");
    stop_at_commit_event(c);
    gen_exp[c] += 2;
    expect_control(CmdStop, c, gen_exp[c], "stop at the commit");
    expect_reseed(c, gen_exp[c], 1'b1, 1'b1, "commit and stop");
    wait_clocks(50);
    check(reseed_log.size() == 0, $sformatf(
          "%0d more reseeds after a stop applied in the clock of the commit's pick",
          reseed_log.size()));
    reseed_always = 1'b0;
  endtask

  // Presents a stop in the clock in which the channel's commit event appears,
  // so it is applied in the clock the arbiter picks the commit's reseed
  task automatic stop_at_commit_event(int c);
    int e = c / SlotsPerSample;
    int waited = 0;
    @(negedge clk);
    while (!(events[e].valid && events[e].committed &&
             int'(events[e].slot) == c % SlotsPerSample) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 20000, "no commit event");
    check(reg_req_ready, "register port busy at the commit event");
    reg_req_valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = chan_addr(c, 'h28);
    reg_req.wdata = 32'h4;
    reg_req.strb  = 4'hF;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    forever begin
      @(negedge clk);
      reg_rsp_ready = 1'b1;
      if (reg_rsp_valid) break;
    end
    check(!reg_rsp.error, "stop at the commit refused");
    @(posedge clk);
    #1;
    reg_rsp_ready = 1'b0;
  endtask

  // Enables the TIC with MEAS_EN set to the given bits, with every record checked
  task automatic start_checked_tics(longint period, logic [63:0] enable, output longint first_tic);
    logic [31:0] data;
    bit error;
    longint handshake;
    reg_write(TimebaseBase + 20'h008, 32'(period));
    reg_write(TimebaseBase + 20'h014, enable[31:0]);
    reg_write(TimebaseBase + 20'h018, enable[63:32]);
    reg_access(1'b1, TimebaseBase + 20'h00C, 32'h1, 4'hF, data, error, -1, handshake);
    first_tic   = handshake + period;
    tic_next    = first_tic;
    tic_period  = period;
    tic_seq_exp = 0;
    meas_en_exp = enable[Channels-1:0];
    tic_pending = '0;
    tic_check   = 1'b1;
  endtask

  task automatic stop_checked_tics();
    reg_write(TimebaseBase + 20'h00C, 32'h0);
    tic_check = 1'b0;
    reg_write(TimebaseBase + 20'h014, 32'h0);
    reg_write(TimebaseBase + 20'h018, 32'h0);
    meas_en_exp = '0;
  endtask

  // Syncs and starts that would be applied in clocks X to X + 3 of a TIC
  // sample, X its first clock, wait until X + 4, so every strobe group's
  // copy shows the count from before them
  task automatic test_tic_window();
    longint period = 1024;
    int groups = (Engines < 4) ? Engines : 4;
    int chans[4];
    longint handshake;
    longint start_sample;
    logic [Channels-1:0] mask = '0;
    $display("syncs and starts in the TIC copy clocks");

    // One stopped channel per strobe group, its counts the same as the stub's
    for (int g = 0; g < groups; g++) begin
      int c = SlotsPerSample * g + g % SlotsPerSample;
      chans[g] = c;
      mask[c]  = 1'b1;
      start_channel(c, 20, 1'b0, 16'h0000, 3, 64, start_sample);
      wait_first_epoch(c);
      reg_write(chan_addr(c, 'h28), 32'h4);
      gen_exp[c]++;
      expect_control(CmdStop, c, gen_exp[c], "stop before the TIC window test");
      expect_reseed(c, gen_exp[c], 1'b1, 1'b0, "stop before the TIC window test");
    end

    start_checked_tics(period, 64'(mask), tic_next);

    // A sync of another count in clock X + k
    for (int k = 0; k < 4; k++) begin
      for (int g = 0; g < groups; g++) begin
        int c = chans[g];
        longint tic = tic_next;
        logic [7:0] count = u_stub.chan[c].primary;
        send_sync(c, gen_exp[c], count + 8'd5, 1'b0, 1'b0, (k < 3) ? tic : tic + 1, k % 3);
        while (!(tic_next > tic && tic_pending == '0)) @(posedge clk);
        wait_clocks(10);
        send_sync(c, gen_exp[c], count, 1'b0, 1'b0);
      end
    end

    // A handoff start applied in clock X + k, four clocks after its handshake
    for (int k = 0; k < 4; k++) begin
      for (int g = 0; g < groups; g++) begin
        int c = chans[g];
        longint tic = tic_next;
        longint at = 3 * tic + longint'(k) - 4;
        logic [15:0] counts = {u_stub.chan[c].secondary, u_stub.chan[c].primary + 8'd7};
        svr_start_rsp_t answer;
        svr_chcmd_t cmd;
        wait_sample(tic - 200);
        send_sync(c, gen_exp[c], counts[7:0], 1'b0, 1'b0);
        tic_count_exp[c] = int'(counts);
        handoff(c, 10000, 1'b0, answer, handshake, at / 3, int'(at % 3), 9 - k);
        gen_exp[c]++;
        check(answer.accepted, "handoff in the TIC window refused");
        next_command(cmd, "handoff in the TIC window");
        pop_code_copy(cmd, "handoff in the TIC window");
        expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "handoff in the TIC window");
        while (!(tic_next > tic && tic_pending == '0)) @(posedge clk);
        wait_clocks(10);
        tic_count_exp[c] = -1;
      end
    end

    stop_checked_tics();
    for (int g = 0; g < groups; g++) begin
      reg_write(chan_addr(chans[g], 'h28), 32'h4);
      gen_exp[chans[g]]++;
    end
  endtask

  // Starts and stops applied in each clock from X - 8 to X, on a channel of
  // each slot, with engines that take every command in its slot clock. One
  // applied before X - 5 is in the channel's copy and in the engine's
  // snapshot, and one applied later is held to X + 4 and in neither. Host
  // starts are applied 14 clocks after their handshake, stops 2 and handoff
  // starts 4.
  task automatic test_tic_start_split();
    localparam int HoldFrom = -5;
    longint period = 1024;
    int chans[SlotsPerSample];
    logic [Channels-1:0] mask = '0;
    logic [31:0] data;
    bit error;
    longint handshake;
    int outcomes[3][SlotsPerSample];
    $display("starts and stops just before the TIC sample");
    u_stub.prompt = 1'b1;

    // Every channel waits for a far start sample, so its counts stay put
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      int c = SlotsPerSample * ((5 * slot) % Engines) + slot;
      chans[slot] = c;
      mask[c] = 1'b1;
      stage_channel(c, 40, 1'b0, 16'h0000, 64'd1 << 40, 3);
      reg_write(chan_addr(c, 'h28), 32'h1);
      gen_exp[c]++;
      hw_exp[c] = 1'b0;
      expect_control(CmdStart, c, gen_exp[c], "start before the TIC split test");
      expect_reseed(c, gen_exp[c], 1'b0, 1'b0, "start before the TIC split test");
      tic_count_exp[c] = 0;
    end

    start_checked_tics(period, 64'(mask), tic_next);

    for (int offset = -8; offset <= 0; offset++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int slot = 0; slot < SlotsPerSample; slot++) begin
          int c = chans[slot];
          longint tic = tic_next;
          bit seen = offset < HoldFrom;
          int delay = (kind == 0) ? 14 : (kind == 1) ? 2 : 4;
          longint at = 3 * tic + longint'(offset - delay);
          logic [31:0] counts;
          svr_cmd_op_e op = (kind == 1) ? CmdStop : CmdStart;
          svr_start_rsp_t answer;
          svr_chcmd_t cmd;

          // Counts that a start would clear
          wait_sample(tic - 200);
          reg_read(chan_addr(c, 'h40), counts);
          send_sync(c, gen_exp[c], counts[7:0] + 8'd9, 1'b0, 1'b0);
          reg_read(chan_addr(c, 'h40), counts);
          tic_count_exp[c] = (seen && op == CmdStart) ? 0 : int'(counts[15:0]);

          // Loop slews reach the queue as the start or stop is applied and
          // must not delay it. The first is for the slot of the clock of the
          // start, so it would hold the engine output for three clocks.
          fork
            slews_at(at + delay - 2, chans[((offset % 3) + 3) % 3],
                     chans[(slot + 1) % SlotsPerSample]);
          join_none

          if (kind == 2) begin
            handoff(c, 64'd1 << 30, 1'b0, answer, handshake, at / 3, int'(at % 3),
                    seen ? 5 : int'(3 * tic + 5 - at));
            check(answer.accepted, "handoff before the TIC refused");
            gen_exp[c]++;
            wait fork;
            drop_logged_slews();
            next_command(cmd, "handoff before the TIC");
            pop_code_copy(cmd, "handoff before the TIC");
          end else begin
            reg_access(1'b1, chan_addr(c, 'h28), (kind == 0) ? 32'h1 : 32'h4, 4'hF, data, error,
                       at / 3, handshake, int'(at % 3));
            check(!error, "start or stop before the TIC refused");
            gen_exp[c]++;
            wait fork;
            drop_logged_slews();
            expect_control(op, c, gen_exp[c], "start or stop before the TIC");
          end
          expect_reseed(c, gen_exp[c], kind == 1, 1'b0, "start or stop before the TIC");

          while (!(tic_next > tic && tic_pending == '0)) @(posedge clk);
          wait_clocks(10);
          corr_log.delete();
          tic_count_exp[c] = (op == CmdStart) ? 0 : int'(counts[15:0]);
          outcomes[kind][slot] = (u_stub.snapshot[c].gen == gen_exp[c]) ? 1 : 0;
          check(outcomes[kind][slot] == int'(seen), $sformatf(
                "%s of channel %0d applied %0d clocks from the TIC sample: snapshot gen %0d, expected %0d",
                (kind == 0) ? "host start" : (kind == 1) ? "stop" : "handoff start", c, offset,
                u_stub.snapshot[c].gen, seen ? gen_exp[c] : byte'(gen_exp[c] - 1)));
        end
      end
      $display("applied at X%0d: snapshot shows host start %0d %0d %0d, stop %0d %0d %0d, handoff %0d %0d %0d",
               offset, outcomes[0][0], outcomes[0][1], outcomes[0][2], outcomes[1][0],
               outcomes[1][1], outcomes[1][2], outcomes[2][0], outcomes[2][1], outcomes[2][2]);
    end

    stop_checked_tics();
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      reg_write(chan_addr(chans[slot], 'h28), 32'h4);
      gen_exp[chans[slot]]++;
      tic_count_exp[chans[slot]] = -1;
    end
    u_stub.prompt = 1'b0;
  endtask

  // SLEWS BESIDE HOST COMMANDS
  typedef enum int {
    HostTimebaseRead,
    HostTimebaseWrite,
    HostStageRead,
    HostStageWrite,
    HostStatusRead,
    HostFlagsWrite,
    HostUnmapped,
    HostStart,
    HostStop,
    HostArm,
    HostSlew,
    HostStaleSlew,
    HostImmCarr,
    HostImmRate,
    HostHandoff
  } host_kind_e;

  localparam int TrialWindow = 72;
  localparam int TrialLead = 8;  // clocks watched before the handshake
  localparam logic [SlewW-1:0] LoopMarker = 44'h0_0000_05A5;
  localparam logic [SlewW-1:0] HostMarker = {32'h0000_0300, 12'd0};

  function automatic bit held(int hold[$], int clock);
    foreach (hold[k]) begin
      if (hold[k] == clock) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Clock counted from the end of reset, read at a negative edge
  function automatic longint clock_now();
    return 3 * longint'(now.sample) + longint'(now.slot);
  endfunction

  // Pushes one loop slew in the clock given
  task automatic loop_slew_at(longint clock, int c);
    @(negedge clk);
    while (clock_now() < clock) @(negedge clk);
    check(clock_now() == clock && slew_ready, $sformatf(
          "loop slew planned for clock %0d pushed in %0d", clock, clock_now()));
    slew_valid   = 1'b1;
    slew.channel = ChannelW'(c);
    slew.gen     = gen_exp[c];
    slew.slew    = LoopMarker;
    @(posedge clk);
    #1;
    slew_valid = 1'b0;
  endtask

  // Sends one host request of the given kind with its handshake in the clock given
  task automatic host_request_at(host_kind_e kind, longint clock, int restart_channel,
                                 int loop_channel, int arm_channel);
    logic [19:0] addr;
    logic [31:0] wdata = '0;
    logic [31:0] rdata;
    bit write = 1'b1;
    bit error;
    bit error_expected = 1'b0;
    longint handshake;
    svr_start_rsp_t answer;
    unique case (kind)
      HostTimebaseRead: begin
        write = 1'b0;
        addr  = TimebaseBase + 20'h000;
      end
      HostTimebaseWrite: begin
        addr  = TimebaseBase + 20'h008;
        wdata = 32'd32736;
      end
      HostStageRead: begin
        write = 1'b0;
        addr  = chan_addr(loop_channel, 'h0C);
      end
      HostStageWrite: begin
        addr  = chan_addr(restart_channel, 'h0C);
        wdata = 32'h0800_0155;
      end
      HostStatusRead: begin
        write = 1'b0;
        addr  = chan_addr(loop_channel, 'h2C);
      end
      HostFlagsWrite: begin
        addr  = chan_addr(loop_channel, 'h44);
        wdata = 32'h7;
      end
      HostUnmapped: begin
        addr = chan_addr(loop_channel, 'h48);
        error_expected = 1'b1;
      end
      HostStart: begin
        addr  = chan_addr(restart_channel, 'h28);
        wdata = 32'h1;
      end
      HostStop: begin
        addr  = chan_addr(restart_channel, 'h28);
        wdata = 32'h4;
      end
      HostArm: begin
        addr  = chan_addr(arm_channel, 'h28);
        wdata = 32'h2;
      end
      HostSlew: begin
        addr  = chan_addr(loop_channel, 'h30);
        wdata = HostMarker[SlewW-1:12];
      end
      HostStaleSlew: begin
        addr = chan_addr(restart_channel, 'h30);
        wdata = 32'h0000_0100;
        error_expected = 1'b1;
      end
      HostImmCarr: begin
        addr  = chan_addr(loop_channel, 'h38);
        wdata = 32'h0123_4567;
      end
      HostImmRate: begin
        addr  = chan_addr(loop_channel, 'h3C);
        wdata = 32'd41;
      end
      default: addr = '0;
    endcase

    if (kind == HostHandoff) begin
      handoff(restart_channel, 64'd1 << 30, 1'b0, answer, handshake, clock / 3, int'(clock % 3));
      check(answer.accepted, "handoff beside a loop slew refused");
    end else begin
      reg_access(write, addr, wdata, 4'hF, rdata, error, clock / 3, handshake, int'(clock % 3));
      check(error == error_expected, $sformatf(
            "%s beside a loop slew: error %0d, expected %0d", kind.name(), error,
            error_expected));
    end
  endtask

  // A loop slew pushed in each clock from four before to 22 after the
  // handshake of every kind of host request. The slew may enter the engine
  // output late only in the two clocks before a start or stop issues, in a
  // clock in which the output is full, and in the clock a host command enters
  // it. Starts and stops must issue a fixed number of clocks after their
  // handshake.
  task automatic test_slew_beside_commands();
    int restart_channel = 0;
    int loop_channel = (Channels > 1) ? 1 : 0;
    int arm_channel = (Channels > 2) ? 2 : 0;
    longint handshake;
    int trials = 0;
    int late = 0;
    $display("loop slews beside host requests");
    u_stub.prompt = 1'b1;

    start_channel(loop_channel, 120, 1'b0, 16'h0A14, 3, 64, handshake);
    if (arm_channel != loop_channel) start_channel(arm_channel, 40, 1'b0, 16'h0A14, 3, 64, handshake);
    fork
      wait_first_epoch(loop_channel);
      wait_first_epoch(arm_channel);
    join
    stage_channel(restart_channel, 40, 1'b0, 16'h0000, 64'd1 << 40, 3);
    reg_write(chan_addr(loop_channel, 'h34), 32'(gen_exp[loop_channel]));
    flush_logs();

    for (int k = 0; k <= HostHandoff; k++) begin
      host_kind_e kind = host_kind_e'(k);
      for (int offset = -4; offset <= 22; offset++) begin
        longint base;
        longint planned;
        longint push;
        bit valid_seen[TrialWindow];
        bit ready_seen[TrialWindow];
        svr_cmd_op_e op_seen[TrialWindow];
        logic [SlewW-1:0] slew_seen[TrialWindow];
        int hold[$];
        int host_load = -1;
        int slew_load = -1;
        int issue = -1;
        int commits = 0;
        svr_cmd_op_e host_op;
        bit commanded;

        if (kind == HostStaleSlew) begin
          reg_write(chan_addr(restart_channel, 'h34), 32'(gen_exp[restart_channel] + 1));
        end
        if (kind == HostArm) commits = u_stub.chan[arm_channel].commits;

        // Handshake in a slot that varies with the offset
        @(negedge clk);
        planned = clock_now() + 24;
        planned = planned - (planned % 3) + (k + offset + 30) % 3;
        base = planned - TrialLead;
        push = planned + offset;

        unique case (kind)
          HostStart: begin
            hold = '{13, 14};
            issue = 15;
          end
          HostStop: begin
            hold = '{1, 2};
            issue = 3;
          end
          HostHandoff: begin
            hold = '{4, 5};
            issue = 6;
          end
          default: ;
        endcase
        commanded = kind inside {HostStart, HostHandoff, HostStop, HostArm, HostSlew, HostImmCarr,
                                 HostImmRate};
        host_op = (kind inside {HostStart, HostHandoff}) ? CmdStart : (kind == HostStop) ? CmdStop :
            (kind == HostArm) ? CmdArm : (kind == HostSlew) ? CmdSlew :
            (kind == HostImmCarr) ? CmdImmCarr : CmdImmCode;

        fork
          host_request_at(kind, planned, restart_channel, loop_channel, arm_channel);
          loop_slew_at(push, loop_channel);
          begin
            @(negedge clk);
            while (clock_now() < base) @(negedge clk);
            for (int t = 0; t < TrialWindow; t++) begin
              valid_seen[t] = corr_cmd_valid;
              ready_seen[t] = corr_cmd_ready;
              op_seen[t]    = corr_cmd.op;
              slew_seen[t]  = corr_cmd.slew;
              @(negedge clk);
            end
          end
        join

        // Load clocks, relative to the handshake
        for (int t = TrialWindow - 1; t > 0; t--) begin
          if (valid_seen[t] && !(valid_seen[t-1] && !ready_seen[t-1])) begin
            if (op_seen[t] == CmdSlew && slew_seen[t] == LoopMarker) slew_load = t - 1 - TrialLead;
            else if (commanded && op_seen[t] == host_op) host_load = t - 1 - TrialLead;
          end
        end

        trials++;
        check(slew_load >= offset + 1, $sformatf(
              "%s, slew pushed at %0d: loaded at %0d", kind.name(), offset, slew_load));
        check(!held(hold, slew_load), $sformatf(
              "%s, slew pushed at %0d: loaded at %0d, just before the issue", kind.name(), offset,
              slew_load));
        if (commanded) begin
          check(host_load >= 0, $sformatf("%s, slew pushed at %0d: no host command seen",
                                          kind.name(), offset));
        end
        if (issue >= 0) begin
          check(host_load == issue, $sformatf(
                "%s, slew pushed at %0d: issued at %0d, expected %0d", kind.name(), offset,
                host_load, issue));
        end
        for (int t = offset + 1; t < slew_load; t++) begin
          int index = t + TrialLead;
          bit full = index >= 0 && index < TrialWindow && valid_seen[index] && !ready_seen[index];
          check(full || t == host_load || held(hold, t), $sformatf(
                "%s, slew pushed at %0d: held in clock %0d", kind.name(), offset, t));
        end
        if (slew_load > offset + 1) late++;

        // Return the channels to their state for the next trial
        wait_clocks(40);
        if (kind == HostArm) begin
          wait_commit(arm_channel, commits);
          gen_exp[arm_channel]++;
          while (u_stub.chan[arm_channel].commits == commits) @(posedge clk);
          wait_clocks(60);
        end
        if (kind inside {HostStart, HostStop, HostHandoff}) gen_exp[restart_channel]++;
        if (kind == HostStaleSlew) reg_write(chan_addr(restart_channel, 'h44), 32'h4);
        flush_logs();
      end
    end
    $display("svr_ctx_tb: %0d slew trials beside host requests, %0d slews held", trials, late);

    reg_write(chan_addr(restart_channel, 'h28), 32'h4);
    gen_exp[restart_channel]++;
    u_stub.prompt = 1'b0;
  endtask

  // Drain the expected commands so later checks start clean
  task automatic flush_logs();
    wait_clocks(200);
    corr_log.delete();
    code_log.delete();
    reseed_log.delete();
    reseed_clock_log.delete();
    answer_log.delete();
  endtask

  int unsigned seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    foreach (stage_moduli[c]) stage_moduli[c] = '0;
    foreach (tic_count_exp[c]) tic_count_exp[c] = -1;
    foreach (gen_exp[c]) begin
      gen_exp[c] = 0;
      hw_exp[c]  = 0;
    end
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    test_reset();
    test_registers();
    test_tic_enable();
    test_start_and_arm();
    flush_logs();
    test_slews_and_immediates();
    flush_logs();
    test_sync_and_lock();
    test_handoff();
    flush_logs();
    test_tic_records(6);
    flush_logs();
    test_start_fence();
    flush_logs();
    test_stale_in_queue();
    flush_logs();
    test_second_start();
    flush_logs();
    test_flags();
    test_tic_busy();
    flush_logs();
    test_start_window();
    flush_logs();
    test_reseed_clock();
    flush_logs();
    test_tic_window();
    flush_logs();
    test_tic_start_split();
    flush_logs();
    test_slew_beside_commands();
    flush_logs();
    test_reset_in_traffic();

    check(u_stub.errors == 0, $sformatf("engine stub found %0d errors", u_stub.errors));
    $display("svr_ctx_tb: %0d engines, seed %0d, %0d checks, %0d errors, %0d TICs, %0d records",
             Engines, seed, checks, errors, tics_checked, records_total);
    $display("svr_ctx_tb: %0d TIC records of the aligned channels with a nonzero count",
             epoch_hits);
    $display("svr_ctx_tb: longest drain %0d clocks from the TIC to its last record", drain_max);
    $display("svr_ctx_tb: %0d dump reads answered, %0d overruns", u_stub.info_checks,
             u_stub.overruns);
    check(u_stub.info_checks > 0, "no dump read was answered");
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "svr_ctx_tb: %0d errors", errors);
    end
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("ERROR: svr_ctx_tb timed out");
    $display("FAIL");
    $fatal(1, "svr_ctx_tb timed out");
  end

endmodule
