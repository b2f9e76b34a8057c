// Unit testbench of the loop against its reference model.
module svr_loop_tb #(
    parameter int unsigned Engines = 16
);
  import svr_pkg::*;
  import svr_loop_ref_pkg::*;

  // engines, bands, FFT size and bus widths, in the order of svr_cfg_t
  localparam svr_cfg_t Cfg = '{Engines, 1, 13, 20, 32, 64, 4};
  localparam int unsigned Channels = SlotsPerSample * Engines;
  localparam int unsigned IssueToSum = 20;  // the set in use is copied
  localparam int unsigned IssueToWrite = 51;
  localparam int unsigned IssueToLate = 58;
  localparam int unsigned LoneBound = 64;
  localparam int unsigned BurstBound = 512;
  localparam longint Watchdog = 4_000_000;

  // CLOCK, RESET AND TIME
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  svr_time_t time_now;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_now <= '0;
    end else begin
      time_now.slot <= (time_now.slot == 2'd2) ? 2'd0 : time_now.slot + 2'd1;
      if (time_now.slot == 2'd2) begin
        time_now.sample <= time_now.sample + 1'b1;
      end
    end
  end

  // DUT AND STUBS
  svr_eng_event_t                event_w              [Engines];
  logic                          dump_rd_valid;
  logic           [ChannelW-1:0] dump_rd_channel;
  svr_dump_t                     dump_rd_data;
  svr_dump_info_t                dump_info;
  logic                          reseed_valid = 1'b0;
  logic                          reseed_ready;
  svr_reseed_t                   reseed_data = '0;
  logic                          upd_valid;
  logic                          upd_ready;
  svr_upd_req_t                  upd_data;
  logic                          upd_rsp_valid;
  svr_upd_rsp_t                  upd_rsp;
  logic                          lock_in_valid;
  svr_lock_in_t                  lock_in;
  logic                          lock_out_valid;
  svr_lock_out_t                 lock_out;
  logic                          rec_valid;
  logic                          rec_ready = 1'b0;
  svr_rec_beat_t                 rec_beat;
  logic          [RecDropW-1:0]  rec_drop;
  logic                          reg_req_valid = 1'b0;
  logic                          reg_req_ready;
  svr_reg_req_t                  reg_req = '0;
  logic                          reg_rsp_valid;
  logic                          reg_rsp_ready = 1'b0;
  svr_reg_rsp_t                  reg_rsp;

  svr_loop #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .event_i          (event_w),
      .dump_rd_valid_o  (dump_rd_valid),
      .dump_rd_channel_o(dump_rd_channel),
      .dump_rd_data_i   (dump_rd_data),
      .dump_info_i      (dump_info),
      .reseed_valid_i   (reseed_valid),
      .reseed_ready_o   (reseed_ready),
      .reseed_i         (reseed_data),
      .upd_valid_o      (upd_valid),
      .upd_ready_i      (upd_ready),
      .upd_o            (upd_data),
      .upd_rsp_valid_i  (upd_rsp_valid),
      .upd_rsp_i        (upd_rsp),
      .lock_valid_o     (lock_in_valid),
      .lock_o           (lock_in),
      .lock_valid_i     (lock_out_valid),
      .lock_i           (lock_out),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_beat_o       (rec_beat),
      .rec_drop_o       (rec_drop),
      .reg_req_valid_i  (reg_req_valid),
      .reg_req_ready_o  (reg_req_ready),
      .reg_req_i        (reg_req),
      .reg_rsp_valid_o  (reg_rsp_valid),
      .reg_rsp_ready_i  (reg_rsp_ready),
      .reg_rsp_o        (reg_rsp)
  );

  svr_loop_engine_stub #(
      .Engines(Engines)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .event_o          (event_w),
      .dump_rd_valid_i  (dump_rd_valid),
      .dump_rd_channel_i(dump_rd_channel),
      .dump_rd_data_o   (dump_rd_data),
      .dump_info_o      (dump_info),
      .upd_valid_i      (upd_valid),
      .upd_ready_o      (upd_ready),
      .upd_i            (upd_data),
      .upd_rsp_valid_o  (upd_rsp_valid),
      .upd_rsp_o        (upd_rsp)
  );

  svr_loop_lock_stub u_lock (
      .clk         (clk),
      .rst_n       (rst_n),
      .lock_valid_i(lock_in_valid),
      .lock_i      (lock_in),
      .lock_valid_o(lock_out_valid),
      .lock_o      (lock_out)
  );

  // ERRORS
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("%0t ERROR: %s", $time, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // MODEL STATE
  typedef struct {
    bit          reseed;
    int unsigned channel;
    svr_reseed_t data;
    longint      arrival;
    int          ahead;  // reseeds of the channel that arrived before the dump
  } item_t;

  typedef struct {
    longint       clock;
    svr_upd_req_t upd;
  } expect_upd_t;

  chan_state_t chan[Channels];
  bit seeded_since[Channels];  // reseed issued after the channel's dump in flight
  int pending_seeds[Channels];  // reseeds arrived and not yet issued
  item_t queue[$];  // dumps
  item_t seeds[$];  // reseeds
  entry_t flight[longint];  // dumps in flight by issue clock
  longint seed_issue[$];  // reseeds issued, for the lock port check
  svr_reseed_t seed_data[$];
  expect_upd_t expect_upd[$];
  logic [31:0][31:0] expect_rec[$];
  longint cycle = 0;
  longint last_issue = -1000;
  longint last_seed_arrival = -1000;
  longint pending_upd_issue = -1;  // entry whose update waits for its response
  bit upd_open = 0;  // an update is presented and not yet taken

  // host view of the last written update and discriminators
  longint view_carr[Channels];
  longint view_code[Channels];
  longint view_sample[Channels];
  int view_pll[Channels];
  int view_fll[Channels];
  int view_dll[Channels];
  bit view_updated[Channels];
  bit view_judged[Channels];

  // latency figures
  longint event_clock[Channels];
  longint last_latency[Channels];
  bit event_alone[Channels];
  longint worst_lone = 0;
  longint worst_any = 0;
  int updates_seen = 0;
  int records_seen = 0;
  int records_expected = 0;
  int records_dropped = 0;  // by the model
  int drops_reported = 0;  // by rec_drop_o
  bit sink_hold = 0;  // the record sink takes nothing
  int held_allocs = 0;  // record slots taken while the sink holds
  int stale_records = 0;
  int software_records = 0;
  int filter_records = 0;

  initial begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      chan[channel] = '{default: 0};
      chan[channel].ctl.stopped = 1;
      chan[channel].ctl.fresh = 1;
      chan[channel].busy_until = -1;
      pending_seeds[channel] = 0;
      view_updated[channel] = 0;
      view_judged[channel] = 0;
    end
  end

  // MODEL, ONE STEP PER CLOCK
  // Each step looks at the clock that ends at this edge: write-back checks
  // first, then the issue decision, then the arrivals of the clock.
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
    end else begin
      model_step();
      cycle++;
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog expired");
      end
    end
  end

  function automatic void model_step();
    longint issued_at;

    // Write-back
    issued_at = cycle - IssueToWrite;
    if (flight.exists(issued_at)) begin
      entry_t e;
      e = flight[issued_at];
      e.keep = !seeded_since[e.channel];
      if (e.live && e.keep) begin
        write_back(e, chan[e.channel]);
      end
      if (e.live) begin
        view_judged[e.channel] = 1;
        view_pll[e.channel] = e.pll;
        view_fll[e.channel] = e.fll;
        view_dll[e.channel] = e.dll;
      end
      e.sent = e.live && e.ctl.hardware && !e.ctl.stopped;
      if (e.sent) begin
        expect_upd_t x;
        x.clock = cycle;
        x.upd = '0;
        x.upd.channel = ChannelW'(e.channel);
        x.upd.gen = e.dump.gen;
        x.upd.carr_inc = e.filter ? 32'(e.carr_word) : e.dump.carr_inc;
        x.upd.code_inc = e.filter ? 32'(e.code_word) : e.dump.code_inc;
        expect_upd.push_back(x);
        pending_upd_issue = issued_at;
      end
      flight[issued_at] = e;
    end

    // Record
    issued_at = cycle - IssueToLate;
    if (flight.exists(issued_at)) begin
      logic [31:0][31:0] words;
      entry_t e;
      e = flight[issued_at];
      if (e.written) begin
        view_updated[e.channel] = 1;
        view_carr[e.channel] = e.filter ? e.carr_word : longint'(e.dump.carr_inc);
        view_code[e.channel] = e.filter ? e.code_word : longint'(e.dump.code_inc);
        view_sample[e.channel] = e.upd_sample;
      end
      stale_records += !e.live;
      software_records += !e.ctl.hardware;
      filter_records += e.live && e.filter;
      record(e, words);
      if (e.has_slot) begin
        expect_rec.push_back(words);
        records_expected++;
      end else begin
        records_dropped++;
      end
      flight.delete(issued_at);
    end

    // Dump data arrives two clocks after the issue and is judged at once
    issued_at = cycle - 2;
    if (flight.exists(issued_at)) begin
      entry_t e;
      e = flight[issued_at];
      e.dump = dump_rd_data;
      e.info = dump_info;
      e.live = int'(e.dump.gen) == e.ctl.gen && e.clear;
      e.lock = canned_lock(lock_input(e));
      flight[issued_at] = e;
    end

    // The coefficient set in use is copied with the lock result
    issued_at = cycle - IssueToSum;
    if (flight.exists(issued_at)) begin
      entry_t e;
      e = flight[issued_at];
      evaluate(e, chan[e.channel]);
      flight[issued_at] = e;
    end

    check_issue();
    check_lock_port();
    check_update_port();
    drops_reported += int'(rec_drop);

    // Arrivals
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      if (event_w[engine].dump) begin
        item_t item;
        item.reseed = 0;
        item.channel = SlotsPerSample * engine + 32'(event_w[engine].slot);
        item.arrival = cycle;
        event_clock[item.channel] = cycle;
        item.ahead = pending_seeds[item.channel];
        event_alone[item.channel] = queue.size() == 0 && chan[item.channel].busy_until < cycle &&
            pending_seeds[item.channel] == 0;
        queue.push_back(item);
      end
    end
    if (reseed_valid && reseed_ready) begin
      item_t item;
      item.reseed  = 1;
      item.channel = 32'(reseed_data.channel);
      item.data    = reseed_data;
      item.arrival = cycle;
      seeds.push_back(item);
      last_seed_arrival = cycle;
      chan[item.channel].gen_now = int'(reseed_data.gen);
      pending_seeds[item.channel]++;
    end

    // Coefficient writes are seen from the next clock
    if (reg_req_valid && reg_req_ready && reg_req.write && reg_req.addr[19:8] == 12'h040 &&
        reg_req.addr[5:2] <= 4'd8 && reg_req.addr[1:0] == 2'd0) begin
      int set;
      int word;
      set  = int'(reg_req.addr[7:6]);
      word = int'(reg_req.addr[5:2]);
      if (word == 0) begin
        coef_sets[set].emlp = reg_req.wdata[0];
        coef_sets[set].four_quadrant = reg_req.wdata[1];
        coef_sets[set].sync_set = int'(reg_req.wdata[5:4]);
      end else begin
        coef_sets[set].k[word-1] = longint'($signed(reg_req.wdata));
      end
    end
  endfunction

  function automatic svr_lock_in_t lock_input(entry_t e);
    svr_lock_in_t value;
    value          = '0;
    value.live     = e.live;
    value.channel  = ChannelW'(e.channel);
    value.gen      = e.dump.gen;
    value.lock_set = 2'(e.ctl.lock_set);
    value.sample   = e.dump.sample;
    value.acc      = e.dump.acc;
    return value;
  endfunction

  // Dumps are served in arrival order ahead of reseeds, except that a dump
  // waits for the reseeds of its own channel that arrived before it. A
  // reseed goes only when no dump waits or the head dump waits for it, and
  // a dump whose channel is busy holds back both.
  function automatic void check_issue();
    bit    issue;
    bit    seed_turn;
    item_t head;
    issue = 0;
    seed_turn = queue.size() == 0 || (queue[0].arrival + 3 <= cycle && queue[0].ahead != 0);
    if (cycle >= last_issue + 8) begin
      if (queue.size() != 0 && queue[0].arrival + 3 <= cycle && queue[0].ahead == 0) begin
        head  = queue[0];
        issue = chan[head.channel].busy_until < cycle;
      end else if (seed_turn && seeds.size() != 0 && seeds[0].arrival + 3 <= cycle) begin
        head  = seeds[0];
        issue = 1;
      end
    end
    if (dump_rd_valid != (issue && !head.reseed) ||
        (dump_rd_valid && 32'(dump_rd_channel) != head.channel)) begin
      fail($sformatf(
           "clock %0d: dump read %0b channel %0d, model expects %0b channel %0d",
           cycle,
           dump_rd_valid,
           dump_rd_channel,
           issue && !head.reseed,
           head.channel
           ));
    end
    if (!issue) begin
      return;
    end
    if (head.reseed) begin
      void'(seeds.pop_front());
      foreach (queue[k]) begin
        if (queue[k].channel == head.channel && queue[k].ahead != 0) queue[k].ahead--;
      end
    end else begin
      void'(queue.pop_front());
    end
    last_issue = cycle;
    if (head.reseed) begin
      ctl_t ctl;
      ctl = '{default: 0};
      ctl.gen      = int'(head.data.gen);
      ctl.hardware = head.data.hardware;
      ctl.stopped  = head.data.stop;
      ctl.coef_set = int'(head.data.coef_set);
      ctl.lock_set = int'(head.data.lock_set);
      ctl.fresh    = 1;
      chan[head.channel].ctl = ctl;
      seeded_since[head.channel] = 1;
      pending_seeds[head.channel]--;
      seed_issue.push_back(cycle);
      seed_data.push_back(head.data);
    end else begin
      entry_t e;
      e = '{default: 0};
      e.channel = int'(head.channel);
      e.issue = cycle;
      e.ctl = chan[head.channel].ctl;
      e.clear = pending_seeds[head.channel] == 0;
      e.has_slot = !sink_hold || held_allocs < 32;
      held_allocs += sink_hold;
      chan[head.channel].busy_until = cycle + IssueToWrite;
      seeded_since[head.channel] = 0;
      flight[cycle] = e;
    end
  endfunction

  function automatic void check_lock_port();
    longint issued_at;
    bit     expected;
    issued_at = cycle - 3;
    expected  = 0;
    if (flight.exists(issued_at)) begin
      svr_lock_in_t want;
      expected = 1;
      want = lock_input(flight[issued_at]);
      if (!lock_in_valid || lock_in != want) begin
        fail($sformatf(
             "clock %0d: lock input differs for channel %0d", cycle, flight[issued_at].channel));
      end
    end
    if (seed_issue.size() != 0 && seed_issue[0] == issued_at) begin
      svr_lock_in_t want;
      svr_reseed_t  seed;
      void'(seed_issue.pop_front());
      seed = seed_data.pop_front();
      expected = 1;
      want = '0;
      want.reseed = 1;
      want.channel = seed.channel;
      want.gen = seed.gen;
      want.lock_set = seed.lock_set;
      want.stop = seed.stop;
      if (!lock_in_valid || lock_in != want) begin
        fail($sformatf(
             "clock %0d: lock input of a reseed differs: %0d %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d",
             cycle,
             lock_in_valid,
             lock_in.reseed,
             lock_in.channel,
             lock_in.gen,
             lock_in.lock_set,
             lock_in.stop,
             want.reseed,
             want.channel,
             want.gen,
             want.lock_set,
             want.stop
             ));
      end
    end
    if (lock_in_valid && !expected) begin
      fail($sformatf("clock %0d: unexpected lock input", cycle));
    end
  endfunction

  function automatic void check_update_port();
    if (upd_valid && !upd_open) begin
      if (expect_upd.size() == 0) begin
        fail($sformatf("clock %0d: unexpected update for channel %0d", cycle, upd_data.channel));
      end else begin
        expect_upd_t x;
        x = expect_upd.pop_front();
        if (x.clock != cycle || x.upd != upd_data) begin
          fail(
              $sformatf(
              "clock %0d: update %p, model expects %p at clock %0d", cycle, upd_data, x.upd, x.clock
              ));
        end
      end
    end
    if (expect_upd.size() != 0 && expect_upd[0].clock < cycle) begin
      fail($sformatf("clock %0d: update expected at clock %0d missing", cycle, expect_upd[0].clock
           ));
      void'(expect_upd.pop_front());
    end
    upd_open = upd_valid && !upd_ready;
    if (upd_valid && upd_ready) begin
      longint latency;
      int unsigned channel;
      channel = 32'(upd_data.channel);
      latency = cycle - event_clock[channel];
      last_latency[channel] = latency;
      updates_seen++;
      if (latency > worst_any) worst_any = latency;
      if (event_alone[channel] && latency > worst_lone) worst_lone = latency;
      if (latency > BurstBound) begin
        fail($sformatf("update of channel %0d took %0d clocks", channel, latency));
      end
      if (event_alone[channel] && latency > LoneBound) begin
        fail($sformatf("lone update of channel %0d took %0d clocks", channel, latency));
      end
    end
    if (upd_rsp_valid) begin
      if (pending_upd_issue < 0 || !flight.exists(pending_upd_issue)) begin
        fail($sformatf("clock %0d: update response without an update", cycle));
      end else begin
        flight[pending_upd_issue].written = upd_rsp.written;
        flight[pending_upd_issue].upd_sample = longint'(upd_rsp.sample);
      end
    end
  endfunction

  // Deepest use of the record buffer, in records
  int buffer_peak = 0;
  bit measure_peak = 1;

  always @(posedge clk) begin
    int used;
    used = int'(6'(u_dut.u_recorder.u_record.reserved_q - u_dut.u_recorder.u_record.read_q));
    if (measure_peak && used > buffer_peak) buffer_peak = used;
  end

  // RECORD SINK
  // The host holds ready low for at most one four-beat record after a dump
  // record, as the record writer does when another ring is waiting.
  int                stall_left = 0;
  int                stall_max = 4;
  int                beat_index = 0;
  logic [31:0][31:0] got;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        for (int lane = 0; lane < 4; lane++) begin
          got[4*beat_index+lane] = rec_beat.data[32*lane+:32];
        end
        if (rec_beat.last != (beat_index == 7)) begin
          fail("record last flag misplaced");
        end
        beat_index++;
        if (beat_index == 8) begin
          beat_index = 0;
          records_seen++;
          compare_record();
          stall_left = (stall_max > 0) ? $urandom_range(stall_max, 0) : 0;
        end
      end
      if (sink_hold) begin
        rec_ready <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        rec_ready <= 1'b0;
      end else begin
        rec_ready <= 1'b1;
      end
    end
  end

  function automatic void compare_record();
    logic [31:0][31:0] want;
    if (expect_rec.size() == 0) begin
      fail("record without a model record");
      return;
    end
    want = expect_rec.pop_front();
    for (int w = 0; w < 32; w++) begin
      if (w == 1) begin
        if (got[1][31:16] != want[1][31:16] || got[1][15:0] != '0) begin
          fail($sformatf(
               "record of channel %0d word 1: %h, model %h", want[0][11:4], got[1], want[1]));
        end
      end else if (got[w] != want[w]) begin
        fail($sformatf(
             "record of channel %0d word %0d: %h, model %h", want[0][11:4], w, got[w], want[w]));
      end
    end
  endfunction

  // REGISTER ACCESS
  int unsigned reg_waits;  // clocks an offered access waited for a dump issue

  always @(posedge clk) begin
    if (reg_req_valid && !reg_req_ready && u_dut.dump_at_q[1]) begin
      reg_waits <= reg_waits + 1;
    end
  end

  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge clk);
    reg_req_valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= addr;
    reg_req.wdata <= wdata;
    reg_req.strb  <= '1;
    do @(posedge clk); while (!reg_req_ready);
    reg_req_valid <= 1'b0;
    reg_rsp_ready <= 1'b1;
    do @(posedge clk); while (!reg_rsp_valid);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_rsp_ready <= 1'b0;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        error;
    reg_access(1'b1, addr, data, unused, error);
    if (error) fail($sformatf("write of %h answered SLVERR", addr));
  endtask

  task automatic reg_expect(input logic [19:0] addr, input logic [31:0] data, input bit error);
    logic [31:0] value;
    logic        answer;
    reg_access(1'b0, addr, '0, value, answer);
    if (answer != error || (!error && value != data)) begin
      fail($sformatf(
           "read of %h gave %h error %0b, expected %h error %0b", addr, value, answer, data, error
           ));
    end
  endtask

  // STIMULUS HELPERS
  int dump_number[Channels];

  task automatic send_reseed(input int unsigned channel, input int unsigned gen, input bit hardware,
                             input int unsigned coef_set, input bit stop);
    @(posedge clk);
    reseed_valid         <= 1'b1;
    reseed_data          <= '0;
    reseed_data.channel  <= ChannelW'(channel);
    reseed_data.gen      <= GenW'(gen);
    reseed_data.hardware <= hardware;
    reseed_data.coef_set <= 2'(coef_set);
    reseed_data.lock_set <= 2'(channel);
    reseed_data.stop     <= stop;
    do @(posedge clk); while (!reseed_ready);
    reseed_valid <= 1'b0;
  endtask

  function automatic svr_dump_t make_dump(int unsigned channel);
    svr_dump_t   dump;
    int unsigned scale;
    dump  = '0;
    scale = $urandom_range(25, 0);
    for (int a = 0; a < NumAccs; a++) begin
      longint value;
      value = longint'($urandom) % (64'sd1 <<< scale);
      if ($urandom_range(1, 0)) value = -value;
      if ($urandom_range(40, 0) == 0) value = -(64'sd1 <<< 25);
      dump.acc[a] = AccW'(value);
    end
    if ($urandom_range(30, 0) == 0) dump.acc = '0;
    dump.blanked   = 16'($urandom);
    dump.saturated = $urandom_range(7, 0) == 0;
    dump.overrun   = $urandom_range(7, 0) == 0;
    dump.gen       = u_engine.gen[channel];
    dump.sample    = (SampleW'(dump_number[channel]) << 16) | SampleW'(channel);
    dump.carr_inc  = $urandom;
    dump.code_inc  = $urandom;
    dump_number[channel]++;
    return dump;
  endfunction

  function automatic void post_dump(int unsigned channel);
    svr_dump_info_t info;
    info.primary     = 8'($urandom);
    info.secondary   = 8'($urandom);
    info.stale_write = $urandom_range(3, 0) == 0;
    u_engine.post(channel, make_dump(channel), info);
  endfunction

  task automatic idle(int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic drain();
    do idle(64);
    while (queue.size() != 0 || seeds.size() != 0 || flight.num() != 0 || expect_rec.size() != 0);
  endtask

  int unsigned gen_of[Channels];

  task automatic start_channel(int unsigned channel, bit hardware, int unsigned coef_set);
    gen_of[channel] = (gen_of[channel] + 1) % 256;
    u_engine.gen[channel] = GenW'(gen_of[channel]);
    send_reseed(channel, gen_of[channel], hardware, coef_set, 1'b0);
  endtask

  // COEFFICIENTS
  function automatic longint random_coef(int unsigned top);
    longint value;
    value = longint'($urandom_range(1 << top, 0));
    return $urandom_range(1, 0) ? -value : value;
  endfunction

  task automatic program_sets();
    for (int set = 0; set < 4; set++) begin
      coef_sets[set].emlp = set[0];
      coef_sets[set].four_quadrant = set >= 2;
      coef_sets[set].sync_set = (set + 2) % 4;
      coef_sets[set].k[0] = random_coef(26);
      coef_sets[set].k[1] = random_coef(22);
      coef_sets[set].k[2] = random_coef(16);
      coef_sets[set].k[3] = random_coef(24);
      coef_sets[set].k[4] = random_coef(18);
      coef_sets[set].k[5] = random_coef(28);
      coef_sets[set].k[6] = random_coef(20);
      coef_sets[set].k[7] = random_coef(24);
      if (set == 3) begin
        coef_sets[set].k[0] = -(64'sd1 <<< 31);
        coef_sets[set].k[7] = 64'sd2147483647;
      end
      reg_write(20'h04000 + 20'(set * 'h40), {
                26'd0,
                2'(coef_sets[set].sync_set),
                2'd0,
                coef_sets[set].four_quadrant,
                coef_sets[set].emlp
                });
      for (int word = 0; word < 8; word++) begin
        reg_write(20'h04004 + 20'(set * 'h40 + word * 4), 32'(coef_sets[set].k[word]));
      end
    end
    for (int set = 0; set < 4; set++) begin
      reg_expect(20'h04000 + 20'(set * 'h40), {
                 26'd0,
                 2'(coef_sets[set].sync_set),
                 2'd0,
                 coef_sets[set].four_quadrant,
                 coef_sets[set].emlp
                 }, 0);
      for (int word = 0; word < 8; word++) begin
        reg_expect(20'h04004 + 20'(set * 'h40 + word * 4), 32'(coef_sets[set].k[word]), 0);
      end
    end
    reg_expect(20'h04024, '0, 1);
    reg_expect(20'h04200, '0, 1);
    reg_expect(20'h08000 + 20'h00A0, '0, 1);
    reg_expect(20'h04002, '0, 1);
  endtask

  task automatic check_views();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      logic [19:0] base;
      ctl_t        ctl;
      base = 20'h08000 + 20'(channel * 'h100);
      ctl  = chan[channel].ctl;
      reg_expect(base + 20'h80, {
                 6'd0,
                 2'(ctl.lock_set),
                 8'(ctl.sum_count),
                 1'b0,
                 ctl.sum_open,
                 ctl.prev_valid,
                 ctl.fresh,
                 2'(ctl.coef_set),
                 ctl.stopped,
                 ctl.hardware,
                 8'(chan[channel].gen_now)
                 }, 0);
      reg_expect(base + 20'h84, 32'(ctl.dump_count), 0);
      reg_expect(base + 20'h88, view_updated[channel] ? 32'(view_carr[channel]) : '0, 0);
      reg_expect(base + 20'h8C, view_updated[channel] ? 32'(view_code[channel]) : '0, 0);
      reg_expect(base + 20'h90, view_updated[channel] ? 32'(view_sample[channel]) : '0, 0);
      reg_expect(base + 20'h94, view_updated[channel] ? 32'(view_sample[channel] >> 32) : '0, 0);
      reg_expect(base + 20'h98,
                 view_judged[channel] ? {16'(view_fll[channel]), 16'(view_pll[channel])} : '0, 0);
      reg_expect(base + 20'h9C, view_judged[channel] ? {16'd0, 16'(view_dll[channel])} : '0, 0);
    end
  endtask

  // TESTS
  string test_name;

  task automatic test_lone();
    start_channel(5 % Channels, 1, 0);
    idle(100);
    post_dump(5 % Channels);
    drain();
    if (worst_lone == 0 || worst_lone > LoneBound) begin
      fail($sformatf("lone dump latency %0d", worst_lone));
    end
    $display("lone dump: update %0d clocks after the dump event", worst_lone);
  endtask

  task automatic test_burst();
    longint earlier_worst;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      lock_cfg[channel].mode  = 0;
      lock_cfg[channel].block = 1;
      start_channel(channel, 1, channel % 2);
    end
    idle(600);
    earlier_worst = worst_any;
    worst_any = 0;
    reg_waits = 0;
    fork
      begin
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          post_dump(channel);
        end
        drain();
      end
      // Coefficient reads run through the burst and meet the clocks in which
      // the pipeline holds the control RAM.
      for (int unsigned read = 0; read < 64; read++) begin
        reg_expect(20'h04004 + 20'((read % 8) * 4), 32'(coef_sets[0].k[read % 8]), 0);
      end
    join
    if (reg_waits == 0) fail("no register access met a dump issue");
    $display("burst of %0d dumps: %0d register access clocks held by a dump issue", Channels,
             reg_waits);
    $display("burst of %0d dumps: last update %0d clocks after its dump event", Channels,
             worst_any);
    if (worst_any > BurstBound) fail("burst exceeded its bound");
    if (earlier_worst > worst_any) worst_any = earlier_worst;
  endtask

  // The dump is posted at a falling edge and appears in the next clock.
  function automatic int unsigned post_next(int unsigned engine);
    int unsigned channel;
    channel = SlotsPerSample * engine + (32'(time_now.slot) + 1) % SlotsPerSample;
    post_dump(channel);
    return channel;
  endfunction

  // A lone dump meets a reseed of another channel that entered the queue
  // shortly before it. In the last round a dump of a third channel is issued
  // four clocks before the lone dump's event, so a reseed served first would
  // be issued in t + 4 and the dump in t + 12.
  task automatic test_lone_behind_reseed();
    int unsigned lone;
    int unsigned other;
    int unsigned early;
    for (int round = 0; round < 3; round++) begin
      drain();
      idle(20);
      other = SlotsPerSample * 2 + 1;
      gen_of[other] = (gen_of[other] + 1) % 256;
      u_engine.gen[other] = GenW'(gen_of[other]);
      @(negedge clk);
      if (round == 2) begin
        early = post_next(3);
        repeat (5) @(negedge clk);
      end
      reseed_valid         <= 1'b1;
      reseed_data          <= '0;
      reseed_data.channel  <= ChannelW'(other);
      reseed_data.gen      <= GenW'(gen_of[other]);
      reseed_data.hardware <= 1'b1;
      reseed_data.lock_set <= 2'(other);
      @(negedge clk);
      reseed_valid <= 1'b0;
      // the dump comes two clocks after the reseed's entry, or three in round 1
      if (round == 1) @(negedge clk);
      lone = post_next(0);
      drain();
      if (!event_alone[lone]) fail($sformatf("dump of channel %0d was not alone", lone));
      if (last_latency[lone] > LoneBound) fail("lone dump behind a reseed missed its bound");
      $display("lone dump %0d clocks after a reseed: update %0d clocks after the dump event",
               round == 1 ? 3 : 2, last_latency[lone]);
    end
  endtask

  bit seeds_sending = 0;

  // Every channel dumps in one sample while eight reseeds wait, and the first
  // dump event falls in the clock of a reseed's issue.
  task automatic test_burst_with_reseeds();
    longint earlier_worst;
    earlier_worst = worst_any;
    worst_any = 0;
    seeds_sending = 1;
    drain();
    fork
      begin
        for (int unsigned k = 0; k < 16; k++) begin
          start_channel((k * 7 + 1) % Channels, 1, k % 4);
        end
        seeds_sending = 0;
      end
    join_none
    // wait for the fourth reseed issue, with the FIFO full behind it
    for (int issues = 0; issues < 4; issues++) begin
      do @(negedge clk); while (!(u_dut.issue && u_dut.issue_reseed));
    end
    if (seeds.size() < 8) fail($sformatf("%0d reseeds waiting, expected 8", seeds.size()));
    repeat (7) @(negedge clk);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      post_dump(channel);
    end
    @(negedge clk);
    if (!(u_dut.issue && u_dut.issue_reseed)) fail("no reseed issued in the clock of the first dump");
    wait (!seeds_sending);
    drain();
    $display("burst of %0d dumps with 8 reseeds waiting: last update %0d clocks after its dump event",
             Channels, worst_any);
    if (worst_any > BurstBound) fail("burst with reseeds waiting exceeded its bound");
    if (earlier_worst > worst_any) worst_any = earlier_worst;
  endtask

  task automatic test_reseed_behind();
    int unsigned target;
    target = Channels - 1;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      post_dump(channel);
    end
    idle(6);
    // the target's dump waits behind the burst when its start arrives
    start_channel(target, 1, 1);
    post_dump(target);
    drain();
  endtask

  task automatic test_stale();
    int unsigned channel;
    channel = 1 % Channels;
    // A start whose reseed arrives while the old use still dumps
    gen_of[channel] = (gen_of[channel] + 1) % 256;
    send_reseed(channel, gen_of[channel], 1, 0, 1'b0);
    post_dump(channel);  // still the old generation
    idle(200);
    u_engine.gen[channel] = GenW'(gen_of[channel]);
    post_dump(channel);
    idle(200);
    // The engine moved on before the loop heard of it
    u_engine.gen[channel] = GenW'((gen_of[channel] + 1) % 256);
    post_dump(channel);
    drain();
    u_engine.gen[channel] = GenW'(gen_of[channel]);
  endtask

  task automatic test_software();
    int unsigned channel;
    channel = 2 % Channels;
    start_channel(channel, 0, 0);
    repeat (4) begin
      post_dump(channel);
      idle(150);
    end
    drain();
  endtask

  task automatic test_reseed_then_dump();
    int unsigned channel;
    channel = 4 % Channels;
    fork
      start_channel(channel, 1, 2);
      begin
        idle(1);
        post_dump(channel);
      end
    join
    post_dump(channel);
    drain();
    // A dump of the new generation ahead of its own reseed in the queue
    gen_of[channel] = (gen_of[channel] + 1) % 256;
    u_engine.gen[channel] = GenW'(gen_of[channel]);
    post_dump(channel);
    idle(4);
    send_reseed(channel, gen_of[channel], 1, 1, 1'b0);
    idle(100);
    post_dump(channel);
    drain();
  endtask

  // The sink takes nothing while all channels dump, so the buffer fills and
  // every record beyond its 32 slots is dropped and reported.
  task automatic test_record_drop();
    int dropped_before;
    dropped_before = records_dropped;
    measure_peak = 0;
    sink_hold = 1;
    held_allocs = 0;
    idle(20);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      post_dump(channel);
    end
    idle(8 * Channels + 100);
    if (records_dropped - dropped_before != (Channels > 32 ? Channels - 32 : 0)) begin
      fail($sformatf("model dropped %0d records", records_dropped - dropped_before));
    end
    sink_hold = 0;
    drain();
    if (drops_reported != records_dropped) begin
      fail($sformatf("%0d records dropped, %0d reported on rec_drop_o", records_dropped,
                     drops_reported));
    end
    reg_expect(20'h04100, 32'(records_dropped), 0);
    measure_peak = 1;
  endtask

  // Every gain of the set in use is rewritten while a dump runs its
  // filters. The dump must use the set as it was when it was copied.
  task automatic test_coef_race();
    int unsigned channel;
    channel = 3 % Channels;
    lock_cfg[channel].mode  = 0;
    lock_cfg[channel].block = 1;
    start_channel(channel, 1, 1);
    post_dump(channel);
    drain();
    post_dump(channel);
    do @(posedge clk); while (!(dump_rd_valid && 32'(dump_rd_channel) == channel));
    idle(IssueToSum + 1);
    for (int word = 0; word < 8; word++) begin
      reg_write(20'h04044 + 20'(word * 4), $urandom);
    end
    post_dump(channel);
    drain();
  endtask

  // Dumps inside an extended block each send an update with the words
  // they ran with.
  task automatic test_extended();
    int unsigned channel;
    int          updates_before;
    channel = 6 % Channels;
    lock_cfg[channel].mode  = 1;
    lock_cfg[channel].block = 4;
    start_channel(channel, 1, 0);
    updates_before = updates_seen;
    repeat (8) begin
      post_dump(channel);
      idle(100);
    end
    drain();
    if (updates_seen - updates_before != 8) begin
      fail($sformatf("8 dumps in extended blocks gave %0d updates", updates_seen - updates_before));
    end
    lock_cfg[channel].mode = 0;
  endtask

  task automatic test_random(int unsigned rounds);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      lock_cfg[channel].mode  = $urandom_range(2, 0);
      lock_cfg[channel].block = $urandom_range(5, 1);
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if ($urandom_range(3, 0) != 0) post_dump(channel);
      end
      if ($urandom_range(3, 0) == 0) begin
        int unsigned channel;
        channel = $urandom_range(Channels - 1, 0);
        start_channel(channel, $urandom_range(3, 0) != 0, $urandom_range(3, 0));
      end
      // dumps of one channel come an epoch apart, far more than a burst lasts
      idle($urandom_range(1200, 600));
    end
    drain();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($test$plusargs("no_stall")) stall_max = 0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      dump_number[channel] = 1;
      gen_of[channel] = 0;
      lock_cfg[channel].mode = 0;
      lock_cfg[channel].block = 1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    test_name = "coefficients";
    $display("clock %0d: %s", cycle, test_name);
    program_sets();
    test_name = "lone dump";
    $display("clock %0d: %s", cycle, test_name);
    test_lone();
    test_name = "burst";
    $display("clock %0d: %s", cycle, test_name);
    test_burst();
    test_name = "lone dump behind a reseed";
    $display("clock %0d: %s", cycle, test_name);
    test_lone_behind_reseed();
    test_name = "burst with reseeds waiting";
    $display("clock %0d: %s", cycle, test_name);
    test_burst_with_reseeds();
    test_name = "reseed behind a queued dump";
    $display("clock %0d: %s", cycle, test_name);
    test_reseed_behind();
    test_name = "stale generation";
    $display("clock %0d: %s", cycle, test_name);
    test_stale();
    test_name = "software loop";
    $display("clock %0d: %s", cycle, test_name);
    test_software();
    test_name = "reseed then dump";
    $display("clock %0d: %s", cycle, test_name);
    test_reseed_then_dump();
    test_name = "record drop";
    $display("clock %0d: %s", cycle, test_name);
    test_record_drop();
    test_name = "coefficients during a dump";
    $display("clock %0d: %s", cycle, test_name);
    test_coef_race();
    test_name = "extended block";
    $display("clock %0d: %s", cycle, test_name);
    test_extended();
    test_name = "random";
    $display("clock %0d: %s", cycle, test_name);
    test_random(40);
    test_name = "views";
    $display("clock %0d: %s", cycle, test_name);
    check_views();

    $display("updates %0d, records %0d of %0d expected, %0d dropped, stale %0d, software %0d, filtered %0d",
             updates_seen, records_seen, records_expected, records_dropped, stale_records,
             software_records, filter_records);
    $display("worst lone latency %0d, worst latency %0d, record buffer peak %0d", worst_lone,
             worst_any, buffer_peak);
    if (records_seen != records_expected) fail("record count differs");
    if (drops_reported != records_dropped) fail("dropped record count differs");
    if (errors == 0) begin
      $display("self-test PASSED");
    end else begin
      $display("self-test FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
