`timescale 1ns / 1ps

module svr_tb_top #(
    parameter int Engines = 1,
    parameter int Bands = 1,
    parameter int FftLog2Max = 13
);

  import svr_pkg::*;
  import svr_rf_pkg::*;

  localparam svr_cfg_t Cfg = '{
      Engines: Engines,
      Bands: Bands,
      FftLog2Max: FftLog2Max,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam int Channels = 3 * Engines;
  localparam int ModelLag = 200;     // samples the model trails the block
  localparam int FirstAgcStep = 4097;  // period of the first gain step on quiet input
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  // REFERENCE MODEL
  import "DPI-C" function void svr_model_init(int engines, int bands);
  import "DPI-C" function void svr_model_reset();
  import "DPI-C" function void svr_model_origin(longint cycle);
  import "DPI-C" function void svr_model_port(int band, int strobes, int xi, int xq);
  import "DPI-C" function void svr_model_step(int agc0, int agc1);
  import "DPI-C" function longint svr_model_now();
  import "DPI-C" function void svr_model_write(int addr, int data, int strb, int resp, longint lo,
                                               longint hi);
  import "DPI-C" function int svr_model_check(int ring, int index, input int words[32]);
  import "DPI-C" function int svr_model_next(output int ring, output int words[32], output longint sample,
                                             output int channel, output real prompt, output int stale);
  import "DPI-C" function int svr_model_errors();
  import "DPI-C" function int svr_model_final(int ring, int published, int lost, longint cutoff);
  import "DPI-C" function longint svr_model_next_epoch(int channel, longint after);
  import "DPI-C" function int svr_model_gen(int channel);
  import "DPI-C" function void svr_model_mask(int ring, int word, int bits);
  import "DPI-C" function int svr_model_counter(int band, int which);
  import "DPI-C" function int svr_model_notch_zero(int band, int notch, longint sample);
  import "DPI-C" function int svr_model_checked();
  import "DPI-C" function int svr_model_dumps();
  import "DPI-C" function void svr_model_reseed(longint cycle, int channel, int gen, int hardware, int coef_set,
                                                int lock_set, int stop);
  import "DPI-C" function void svr_model_update(longint cycle, int channel, int gen, int carr_inc, int code_inc);
  import "DPI-C" function void svr_model_command(longint cycle, int channel, int carrier);
  import "DPI-C" function longint svr_model_corner(int which);

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;
  always #5 clk = ~clk;

  // A reset that is low from time zero has no falling edge, so it would leave every
  // asynchronously reset flop at its random start until the first clock. The resets
  // start high and fall at 1 ns instead, ahead of the first clock edge.
  initial begin
    #1;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
  end

  // SAMPLE PORTS
  logic [Bands-1:0]           rf_valid;
  logic [Bands-1:0][3:0]      rf_i;
  logic [Bands-1:0][3:0]      rf_q;
  logic [Bands-1:0]           smp_valid;
  logic [Bands-1:0][3:0]      smp_i;
  logic [Bands-1:0][3:0]      smp_q;
  logic [Bands-1:0][AgcW-1:0] agc_gain;
  logic                       quiet_input = 1'b1;  // zero samples until a test releases the RF

  assign smp_valid = rf_valid;
  logic [3:0] quiet_i = '0;  // level held on quiet input
  logic [3:0] quiet_q = '0;
  logic odd_input = 1'b0;  // force the LSB of every port sample
  logic [Bands-1:0][3:0] odd_mask;
  assign odd_mask = {Bands{3'b000, odd_input}};
  assign smp_i = quiet_input ? {Bands{quiet_i}} : rf_i | odd_mask;
  assign smp_q = quiet_input ? {Bands{quiet_q}} : rf_q | odd_mask;

  // REGISTER PORT
  logic        s_axil_awvalid, s_axil_awready;
  logic [19:0] s_axil_awaddr;
  logic [2:0]  s_axil_awprot;
  logic        s_axil_wvalid, s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0]  s_axil_wstrb;
  logic        s_axil_bvalid, s_axil_bready;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid, s_axil_arready;
  logic [19:0] s_axil_araddr;
  logic [2:0]  s_axil_arprot;
  logic        s_axil_rvalid, s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;

  // RECORD MASTER
  logic        m_axi_awvalid, m_axi_awready;
  logic [3:0]  m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0]  m_axi_awlen;
  logic [2:0]  m_axi_awsize;
  logic [1:0]  m_axi_awburst;
  logic [3:0]  m_axi_awcache;
  logic [2:0]  m_axi_awprot;
  logic        m_axi_wvalid, m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0]  m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_bvalid, m_axi_bready;
  logic [3:0]  m_axi_bid;
  logic [1:0]  m_axi_bresp;
  logic        irq;

  // DESIGN
  svr_top #(.Cfg(Cfg)) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_valid_i   (smp_valid),
      .smp_i_i       (smp_i),
      .smp_q_i       (smp_q),
      .agc_gain_o    (agc_gain),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq_o         (irq)
  );

  // OUTSIDE DEVICES
  svr_rf_model #(
      .Bands(Bands),
      .Seed (1)
  ) u_rf (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_o(rf_valid),
      .smp_i_o    (rf_i),
      .smp_q_o    (rf_q),
      .agc_gain_i (agc_gain)
  );

  svr_axil_host #(.AddrW(20)) u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_awaddr (s_axil_awaddr),
      .m_axil_awprot (s_axil_awprot),
      .m_axil_wvalid (s_axil_wvalid),
      .m_axil_wready (s_axil_wready),
      .m_axil_wdata  (s_axil_wdata),
      .m_axil_wstrb  (s_axil_wstrb),
      .m_axil_bvalid (s_axil_bvalid),
      .m_axil_bready (s_axil_bready),
      .m_axil_bresp  (s_axil_bresp),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_araddr (s_axil_araddr),
      .m_axil_arprot (s_axil_arprot),
      .m_axil_rvalid (s_axil_rvalid),
      .m_axil_rready (s_axil_rready),
      .m_axil_rdata  (s_axil_rdata),
      .m_axil_rresp  (s_axil_rresp)
  );

  svr_axi_mem #(.IdW(4)) u_mem (
      .clk          (clk),
      .mem_rst_n    (mem_rst_n),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot (m_axi_awprot),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp)
  );

  svr_ring_sb sb;
  bit sb_on[3];  // rings whose records also go through the ring scoreboard

  // RUN STATE
  string test_name;
  int unsigned seed;
  int failures = 0;
  longint unsigned clocks = 0;
  longint unsigned clock_limit = 4_000_000;
  bit verdict_given = 1'b0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 40) $display("%0t CHECK FAILED: %s", $time, text);
  endfunction

  longint latency_worst = 0;  // loop update latencies, see LOOP LATENCY
  longint latency_worst_alone = 0;
  int latency_count = 0;

  function automatic void finish_test(string reason = "");
    int model_errors = svr_model_errors();
    if (verdict_given) return;
    verdict_given = 1'b1;
    if (latency_count != 0)
      $display("loop latency: %0d updates, worst %0d clocks, worst %0d clocks for a dump alone", latency_count,
               latency_worst, latency_worst_alone);
    if (reason == "" && failures == 0 && model_errors == 0 && sb.errors == 0) begin
      $display("TEST %s PASS (%0d clocks, %0d records checked, %0d dumps predicted)", test_name, clocks,
               svr_model_checked(), svr_model_dumps());
    end else begin
      if (reason == "")
        reason = $sformatf("%0d check failures, %0d model mismatches, %0d scoreboard errors", failures,
                           model_errors, sb.errors);
      $display("TEST %s FAIL %s", test_name, reason);
    end
    $finish;
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks == clock_limit) finish_test($sformatf("watchdog after %0d clocks", clocks));
  end

  // RESET QUIET CHECK
  // Every ready and every valid the block drives stays low while rst_n is low and for the
  // two clocks after it rises. The first clock edge of the run is not checked. From a random
  // start the block's synchronized reset can already be low when rst_n falls, and then its
  // flops see no reset edge and clear only at that first clock.
  int released_for = 0;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) released_for <= 0;
    else if (released_for < 1000) released_for <= released_for + 1;
    if (clocks != 0 && (rst_n !== 1'b1 || released_for < 3)) begin
      if ({s_axil_awready, s_axil_wready, s_axil_arready, m_axi_bready} != 0)
        fail($sformatf("a ready is high in reset or %0d clocks after it", released_for));
      if ({m_axi_awvalid, m_axi_wvalid, s_axil_bvalid, s_axil_rvalid, irq} != 0)
        fail($sformatf("a valid or irq_o is high in reset or %0d clocks after it", released_for));
    end
  end

  // LOOP LATENCY
  // Every update the engines take is timed from the engine event of its channel's last
  // dump. The 64-clock bound holds for a dump that enters an empty queue. The queue is
  // not visible here, so a dump counts as alone when no other dump or reseed entered in
  // the QueueDrain clocks before it, the time a full queue of 64 takes to issue.
  localparam longint LatencyAlone = 64;
  localparam longint LatencyAny = 512;
  localparam longint QueueDrain = 3 + 64 * 8;
  longint dump_clock[Channels];
  bit dump_alone[Channels];
  longint last_entry = -QueueDrain - 1;
  longint last_dump_entry = -QueueDrain - 1;
  bit latency_reseeds_too = 1'b0;  // reseeds do not end a dump's time alone

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (dump_clock[c]) dump_clock[c] = -1;
    end else begin
      int entries;
      int dumps;
      longint now;
      entries = 0;
      now = longint'(clocks);
      for (int e = 0; e < Engines; e++) if (u_dut.engine_events[e].valid && u_dut.engine_events[e].dump) entries++;
      dumps = entries;
      if (u_dut.reseed_valid && u_dut.reseed_ready) entries++;
      for (int e = 0; e < Engines; e++)
        if (u_dut.engine_events[e].valid && u_dut.engine_events[e].dump) begin
          dump_clock[3*e+int'(u_dut.engine_events[e].slot)] = now;
          dump_alone[3*e+int'(u_dut.engine_events[e].slot)] =
              latency_reseeds_too ? dumps == 1 && now - last_dump_entry > QueueDrain :
                                    entries == 1 && now - last_entry > QueueDrain;
        end
      if (dumps != 0) last_dump_entry = now;
      if (u_dut.upd_valid && u_dut.upd_ready) begin
        int c;
        longint latency;
        c = int'(u_dut.upd_req.channel);
        if (c >= Channels || dump_clock[c] < 0) begin
          fail($sformatf("update of channel %0d taken with no dump of it waiting", c));
        end else begin
          latency = now - dump_clock[c];
          latency_count++;
          if (latency > latency_worst) latency_worst = latency;
          if (dump_alone[c] && latency > latency_worst_alone) latency_worst_alone = latency;
          if (latency > LatencyAny)
            fail($sformatf("update of channel %0d taken %0d clocks after its dump", c, latency));
          else if (dump_alone[c] && latency > LatencyAlone)
            fail($sformatf("update of channel %0d taken %0d clocks after a dump alone", c, latency));
          dump_clock[c] = -1;
        end
      end
      if (entries != 0) last_entry = now;
    end
  end

  // PORT CAPTURE
  // What the pins held in each clock cycle since the reset release is kept until the model
  // has taken the sample period it belongs to. The period grid is found from the first
  // gain step on quiet input, which the DFE note places in slot 0 of period 4097.
  typedef struct {
    logic [Bands-1:0]           valid;
    logic [Bands-1:0][3:0]      i;
    logic [Bands-1:0][3:0]      q;
    logic [Bands-1:0][AgcW-1:0] agc;
    longint                     rf_index[Bands];
  } cycle_t;

  cycle_t history[$];
  longint history_base = 0;  // cycle of history[0]
  longint cycle = 0;         // cycles since the reset release
  longint origin = -1;       // cycle of slot 0 of period 0
  longint rf_offset[Bands];  // RF sample index minus period
  bit check_agc = 1'b1;

  typedef struct {
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [1:0]  resp;
    longint      lo;
    longint      hi;
  } model_write_t;
  model_write_t early_writes[$];  // writes made before the period grid was known

  function automatic longint period_now();
    return origin < 0 ? -1 : (cycle - origin) / 3;
  endfunction

  function automatic void feed_model();
    longint period = svr_model_now();
    while (origin >= 0 && period <= period_now() - ModelLag) begin
      longint first = origin + 3 * period;
      int agc_seen[2] = '{-1, -1};
      while (history.size() != 0 && history_base < first) begin
        void'(history.pop_front());
        history_base++;
      end
      if (history.size() < 3) break;
      for (int b = 0; b < Bands; b++) begin
        int strobes = 0;
        int xi = 0;
        int xq = 0;
        for (int k = 2; k >= 0; k--)
          if (history[k].valid[b]) begin
            strobes++;
            xi = int'(signed'(history[k].i[b]));
            xq = int'(signed'(history[k].q[b]));
            rf_offset[b] = history[k].rf_index[b] - period;
          end
        svr_model_port(b, strobes, xi, xq);
        if (history[0].agc[b] != history[1].agc[b] || history[0].agc[b] != history[2].agc[b])
          fail($sformatf("band %0d agc_gain_o changes inside period %0d", b, period));
        if (check_agc) agc_seen[b] = int'(history[0].agc[b]);
      end
      svr_model_step(agc_seen[0], agc_seen[1]);
      period++;
    end
  endfunction

  // The model takes reseeds and immediate writes at the handshakes the interconnect shows,
  // and checks every update the engines take. Dump events must sit at T0 + 2 of their sample.
  function automatic void monitor_loop_ports();
    longint clock = cycle - origin;
    if (u_dut.reseed_valid && u_dut.reseed_ready)
      svr_model_reseed(cycle, int'(u_dut.reseed.channel), int'(u_dut.reseed.gen), int'(u_dut.reseed.hardware),
                       int'(u_dut.reseed.coef_set), int'(u_dut.reseed.lock_set), int'(u_dut.reseed.stop));
    if (u_dut.upd_valid && u_dut.upd_ready)
      svr_model_update(cycle, int'(u_dut.upd_req.channel), int'(u_dut.upd_req.gen), int'(u_dut.upd_req.carr_inc),
                       int'(u_dut.upd_req.code_inc));
    if (u_dut.corr_cmd_valid && u_dut.corr_cmd_ready &&
        (u_dut.corr_cmd.op == CmdImmCarr || u_dut.corr_cmd.op == CmdImmCode))
      svr_model_command(cycle, int'(u_dut.corr_cmd.channel), int'(u_dut.corr_cmd.op == CmdImmCarr));
    for (int e = 0; e < Engines; e++)
      if (u_dut.engine_events[e].valid && u_dut.engine_events[e].dump &&
          clock != 3 * longint'(u_dut.engine_events[e].sample) + longint'(u_dut.engine_events[e].slot) + 2)
        fail($sformatf("engine %0d dump event of sample %0d slot %0d in clock %0d of the grid", e,
                       u_dut.engine_events[e].sample, u_dut.engine_events[e].slot, clock));
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      history.delete();
      history_base = 0;
      cycle = 0;
      origin = -1;
      early_writes.delete();
      svr_model_reset();
    end else begin
      cycle_t now;
      now.valid = smp_valid;
      now.i = smp_i;
      now.q = smp_q;
      now.agc = agc_gain;
      for (int b = 0; b < Bands; b++) now.rf_index[b] = u_rf.smp_index[b];
      history.push_back(now);
      if (origin >= 0) monitor_loop_ports();
      if (origin < 0 && agc_gain[0] != AgcW'(32)) begin
        origin = cycle - 3 * FirstAgcStep;
        svr_model_origin(origin);
        foreach (early_writes[k])
          svr_model_write(int'(early_writes[k].addr), early_writes[k].data, int'(early_writes[k].strb),
                          int'(early_writes[k].resp), early_writes[k].lo, early_writes[k].hi);
        early_writes.delete();
      end
      cycle = cycle + 1;
      feed_model();
    end
  end

  // REGISTER ACCESS
  // Every access goes through one server process, so the host model's tasks are expanded
  // once in the generated code instead of at every call site.
  typedef struct {
    bit          write;
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [1:0]  want;      // response expected, 2'b11 for any
    logic [31:0] expected;  // read data expected under mask
    logic [31:0] mask;
  } access_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } answer_t;

  localparam logic [1:0] AnyResp = 2'b11;
  mailbox #(access_t) access_box = new();
  mailbox #(answer_t) answer_box = new();

  initial begin : register_server
    forever begin
      access_t request;
      answer_t answer;
      longint lo;
      access_box.get(request);
      lo = cycle;
      answer.data = '0;
      if (request.write) begin
        u_host.write32(request.addr, request.data, request.strb, answer.resp);
        if (answer.resp != 2'b11) begin
          if (origin < 0)
            early_writes.push_back('{request.addr, request.data, request.strb, answer.resp, lo, cycle});
          else
            svr_model_write(int'(request.addr), request.data, int'(request.strb), int'(answer.resp), lo, cycle);
        end
      end else begin
        u_host.read32(request.addr, answer.data, answer.resp);
      end
      if (request.want != AnyResp && answer.resp !== request.want)
        fail($sformatf("%s %05h answered %0d, expected %0d", request.write ? "write" : "read", request.addr,
                       answer.resp, request.want));
      else if (!request.write && request.mask != 0 && (answer.data & request.mask) !== (request.expected & request.mask))
        fail($sformatf("read %05h = %08h, expected %08h under mask %08h", request.addr, answer.data,
                       request.expected, request.mask));
      cover_access(request, answer);
      answer_box.put(answer);
    end
  end

  task automatic access(input access_t request, output answer_t answer);
    access_box.put(request);
    answer_box.get(answer);
  endtask

  // QUEUED WRITES
  // A batch of writes leaves back to back, each address and each data phase as soon as the
  // one before it was taken, and the responses are taken as they come. The batch holds the
  // host model's write lock, so no single write comes between its writes. The model gets
  // each write with the window from its first phase to its response.
  typedef struct {
    logic [19:0] addr;
    logic [31:0] data;
    logic [1:0]  want;
  } queued_write_t;

  queued_write_t batch[$];
  logic [1:0] batch_resp[$];
  mailbox #(int) batch_box = new();
  mailbox #(int) batch_done_box = new();

  initial begin : batch_server
    forever begin
      int count;
      longint first_phase[$];
      batch_box.get(count);
      u_host.write_lock.get();
      batch_resp.delete();
      first_phase.delete();
      repeat (count) first_phase.push_back(-1);
      @(negedge clk);
      fork
        for (int k = 0; k < count; k++) begin
          bit ok;
          if (first_phase[k] < 0) first_phase[k] = cycle;
          u_host.send_aw(batch[k].addr, ok);
        end
        for (int k = 0; k < count; k++) begin
          bit ok;
          if (first_phase[k] < 0) first_phase[k] = cycle;
          u_host.send_w(batch[k].data, 4'hF, ok);
        end
        for (int k = 0; k < count; k++) begin
          answer_t answer;
          bit ok;
          u_host.take_b(answer.resp, ok);
          answer.data = '0;
          if (!ok) answer.resp = 2'b11;
          if (answer.resp != 2'b11) begin
            if (origin < 0)
              early_writes.push_back('{batch[k].addr, batch[k].data, 4'hF, answer.resp, first_phase[k], cycle});
            else
              svr_model_write(int'(batch[k].addr), batch[k].data, 'hF, int'(answer.resp), first_phase[k], cycle);
          end
          if (batch[k].want != AnyResp && answer.resp !== batch[k].want)
            fail($sformatf("queued write %0d of %0d to %05h answered %0d, expected %0d", k + 1, count,
                           batch[k].addr, answer.resp, batch[k].want));
          cover_access('{1'b1, batch[k].addr, batch[k].data, 4'hF, batch[k].want, '0, '0}, answer);
          batch_resp.push_back(answer.resp);
        end
      join
      u_host.write_lock.put();
      batch_done_box.put(count);
    end
  end

  task automatic write_batch(input queued_write_t writes[$], output logic [1:0] resps[$]);
    int count;
    batch = writes;
    batch_box.put(writes.size());
    batch_done_box.get(count);
    resps = batch_resp;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data, output logic [1:0] resp,
                           input logic [3:0] strb = 4'hF);
    answer_t answer;
    access('{1'b1, addr, data, strb, AnyResp, '0, '0}, answer);
    resp = answer.resp;
  endtask

  // Writes and expects a response
  task automatic wr(input logic [19:0] addr, input logic [31:0] data, input logic [1:0] want = Okay,
                    input logic [3:0] strb = 4'hF);
    answer_t answer;
    access('{1'b1, addr, data, strb, want, '0, '0}, answer);
  endtask

  task automatic rd(input logic [19:0] addr, output logic [31:0] data, input logic [1:0] want = Okay);
    answer_t answer;
    access('{1'b0, addr, '0, '0, want, '0, '0}, answer);
    data = answer.data;
  endtask

  task automatic rd_expect(input logic [19:0] addr, input logic [31:0] want, input logic [31:0] mask = '1);
    answer_t answer;
    access('{1'b0, addr, '0, '0, Okay, want, mask}, answer);
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_period(longint target);
    while (origin < 0 || period_now() < target) @(posedge clk);
  endtask

  task automatic wait_origin();
    int waited = 0;
    while (origin < 0) begin
      @(posedge clk);
      waited++;
      if (waited == 3 * FirstAgcStep + 400) fail("no gain step on quiet input, so no period grid");
    end
  endtask

  // The model has run every sample up to now plus a margin for the loop queue
  task automatic wait_model();
    longint target = period_now() + 40;
    while (svr_model_now() < target) @(posedge clk);
  endtask

  // Generation of a channel once the model has taken every write made so far
  task automatic current_gen(int channel, output int gen);
    wait_model();
    gen = svr_model_gen(channel);
  endtask

  // First epoch of a channel at least lead samples ahead, once the channel runs in the model
  task automatic next_epoch(int channel, output longint epoch, input int lead = 20);
    int tries = 0;
    do begin
      wait_model();
      epoch = svr_model_next_epoch(channel, period_now() + lead);
      tries++;
    end while (epoch < 0 && tries < 400);
    if (epoch < 0) fail($sformatf("channel %0d never ran in the model", channel));
  endtask

  // Quiet input ends on a falling edge, as every pin the testbench drives
  task automatic release_input();
    @(negedge clk);
    quiet_input = 1'b0;
  endtask

  // RESET
  task automatic apply_reset(bit with_memory, int low_clocks = 10);
    @(negedge clk);
    rst_n = 1'b0;
    if (with_memory) mem_rst_n = 1'b0;
    quiet_input = 1'b1;
    repeat (low_clocks) @(negedge clk);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
  endtask

  // RINGS
  localparam logic [19:0] RingBase = 20'h0_0100;
  logic [31:0] ring_base[3];
  int unsigned ring_log2[3];
  int unsigned ring_record[3] = '{128, 64, 64};
  logic [31:0] ring_checked[3];  // next index to check

  function automatic logic [19:0] ring_reg(int ring, int offset);
    return RingBase + 20'(ring * 'h40 + offset);
  endfunction

  task automatic ring_setup(int ring, logic [31:0] base, int unsigned log2_size, bit enable = 1'b1);
    logic [31:0] index;
    ring_base[ring] = base;
    ring_log2[ring] = log2_size;
    wr(ring_reg(ring, 'h0C), 0);
    wr(ring_reg(ring, 'h00), base);
    wr(ring_reg(ring, 'h04), log2_size);
    rd(ring_reg(ring, 'h10), index);
    wr(ring_reg(ring, 'h14), index);
    ring_checked[ring] = index;
    lost_field_last[ring] = 0;
    if (sb_on[ring]) sb.set_ring(ring, base, 1 << log2_size, ring_record[ring], index);
    if (enable) wr(ring_reg(ring, 'h0C), 1);
  endtask

  function automatic void read_record(int ring, logic [31:0] index, output int words[32]);
    int unsigned entries = (1 << ring_log2[ring]) / ring_record[ring];
    logic [31:0] addr = ring_base[ring] + (index % entries) * ring_record[ring];
    for (int beat = 0; beat < 16; beat++) begin
      logic [63:0] value = beat < int'(ring_record[ring] / 8) ? u_mem.store.peek64(addr + 32'(beat * 8)) : '0;
      words[2*beat] = value[31:0];
      words[2*beat+1] = value[63:32];
    end
  endfunction

  // Checks the records published since the last call and hands the ring back to software
  longint ring_read_at[3];         // period of the last WR_INDEX read
  int unsigned lost_field_last[3];  // lost field of the last record checked
  logic [31:0] lost_seen[3];        // LOST at the last check

  task automatic check_ring(int ring, bit consume = 1'b1);
    logic [31:0] published, lost;
    rd(ring_reg(ring, 'h20), lost);
    rd(ring_reg(ring, 'h10), published);
    ring_read_at[ring] = period_now();
    if (lost > lost_seen[ring]) cover_lost(ring);
    lost_seen[ring] = lost;
    wait_model();
    drain_expected();
    if (published - ring_checked[ring] > (1 << ring_log2[ring]) / ring_record[ring])
      fail($sformatf("ring %0d: WR_INDEX moved from %0d to %0d, more than the ring holds", ring,
                     ring_checked[ring], published));
    for (logic [31:0] index = ring_checked[ring]; index != published; index++) begin
      int words[32];
      int unsigned entries = (1 << ring_log2[ring]) / ring_record[ring];
      logic [31:0] addr = ring_base[ring] + (index % entries) * ring_record[ring];
      int unsigned lost_field;
      read_record(ring, index, words);
      void'(svr_model_check(ring, int'(index), words));
      lost_field = words[1] & 'hFFFF;
      if (lost_field < lost_field_last[ring] || lost_field > (lost & 'hFFFF))
        fail($sformatf("ring %0d index %0d: lost field %0d after %0d, LOST is %0d", ring, index, lost_field,
                       lost_field_last[ring], lost));
      lost_field_last[ring] = lost_field;
      if (!u_mem.store.last_burst.exists(addr))
        fail($sformatf("ring %0d index %0d: no burst at %h", ring, index, addr));
      else if (u_mem.store.last_burst[addr].resp != Okay)
        fail($sformatf("ring %0d index %0d: published although its burst got response %0d", ring, index,
                       u_mem.store.last_burst[addr].resp));
    end
    if (sb_on[ring]) sb.check_published(ring, published, lost);
    ring_checked[ring] = published;
    if (consume) wr(ring_reg(ring, 'h14), published);
  endtask

  // Dumps older than the last read, less the record latency, must be published or lost
  task automatic final_ring(int ring);
    wait_clocks(3000);
    check_ring(ring);
    void'(svr_model_final(ring, int'(ring_checked[ring]), int'(lost_seen[ring]), ring_read_at[ring] - 300));
  endtask

  // EXPECTED RECORDS AND TRUTH
  // Channels tracking an RF satellite are checked against its true code phase at every dump.
  svr_rf_sat truth_sat[Channels];
  int truth_band[Channels];
  real truth_limit = 0.2;  // chips
  real truth_worst = 0.0;
  int truth_count = 0;
  real power_sum[Channels][3];  // E, P and L
  real cn0_sum[Channels];       // dB-Hz, from dump word 26
  int cn0_count[Channels];

  function automatic real wrap_chips(real value, int length);
    while (value > length / 2.0) value -= length;
    while (value < -length / 2.0) value += length;
    return value;
  endfunction

  function automatic void drain_expected();
    int ring;
    int words[32];
    longint sample;
    int channel;
    real prompt;
    int stale;
    while (svr_model_next(ring, words, sample, channel, prompt, stale) != 0) begin
      if (ring == 0 && words[0][21]) cover_error.sample(ErrSaturation);
      if (sb_on[ring]) begin
        bit [1023:0] data = '0;
        foreach (words[k]) data[32*k+:32] = words[k];
        sb.expect_record(ring, data, int'(ring_record[ring]));
      end
      if (ring == 0 && channel < Channels && truth_sat[channel] != null && stale == 0) begin
        svr_rf_sat sat = truth_sat[channel];
        longint rf_index = sample - DfeLatency + rf_offset[truth_band[channel]];
        real error = wrap_chips(prompt - sat.code_phase(rf_index), sat.code_length);
        target_record(channel, sample, words, error);
        if ($test$plusargs("show_truth"))
          $display("truth: channel %0d sample %0d prompt %.5f true %.5f error %.5f offset %0d", channel, sample,
                   prompt, sat.code_phase(rf_index), error, rf_offset[truth_band[channel]]);
        if (error < 0) error = -error;
        if (error > truth_worst) truth_worst = error;
        truth_count++;
        if (error > truth_limit)
          fail($sformatf("channel %0d dump at sample %0d: prompt %.4f chips from the true code phase",
                         channel, sample, error));
        track_record(channel, sample, words, error);
        cn0_sum[channel] += real'(words[26] >>> 16 & 'hFFFF) / 256.0;
        cn0_count[channel]++;
        for (int arm = 0; arm < 3; arm++) begin
          real i = real'(words[7+2*arm]);
          real q = real'(words[8+2*arm]);
          power_sum[channel][arm] += i * i + q * q;
          if ($test$plusargs("show_truth"))
            $display("truth: channel %0d sample %0d arm %0d I %0d Q %0d", channel, sample, arm, words[7+2*arm],
                     words[8+2*arm]);
        end
      end
    end
  endfunction

  // CODES AND CHANNELS
  localparam logic [19:0] SlotBase = 20'h0_5000;
  localparam logic [19:0] CodeBase = 20'h1_0000;
  localparam logic [19:0] ChanBase = 20'h0_8000;

  function automatic logic [19:0] chan_reg(int channel, int offset);
    return ChanBase + 20'(channel * 'h100 + offset);
  endfunction

  // Loads chips (1 means -1) into code memory from word first and fills every word of the slot
  task automatic load_memory_code(int slot, int first, bit chips[], bit single, bit data_chips[] = {});
    int length = chips.size();
    int words = (length + 31) / 32;
    for (int w = 0; w < words; w++) begin
      logic [31:0] value = '0;
      for (int k = 0; k < 32; k++) if (32 * w + k < length) value[k] = chips[32*w+k];
      wr(CodeBase + 20'(4 * (first + w)), value);
    end
    if (!single)
      for (int w = 0; w < words; w++) begin
        logic [31:0] value = '0;
        for (int k = 0; k < 32; k++) if (32 * w + k < length) value[k] = data_chips[32*w+k];
        wr(CodeBase + 20'(4 * (first + words + w)), value);
      end
    write_slot(slot, length, single, first, single ? first : first + words);
  endtask

  task automatic write_slot(int slot, int length, bit single, int pilot_first, int data_first,
                            logic [31:0] pilot_source = '0, logic [31:0] data_source = '0,
                            logic [31:0] gold[8] = '{default: '0});
    logic [19:0] base = SlotBase + 20'(slot * 'h40);
    wr(base + 'h00, 32'(length % 16384) | (32'(single) << 16));
    wr(base + 'h04, 0);
    wr(base + 'h08, 0);
    wr(base + 'h10, pilot_source != 0 ? pilot_source : 32'(pilot_first));
    for (int k = 0; k < 4; k++) wr(base + 20'('h14 + 4 * k), gold[k]);
    wr(base + 'h24, data_source != 0 ? data_source : 32'(data_first));
    for (int k = 0; k < 4; k++) wr(base + 20'('h28 + 4 * k), gold[4+k]);
  endtask

  typedef struct {
    int          slot;
    int          modulation;
    int          band;
    logic [31:0] carr_inc;
    logic [31:0] code_inc;
    int          early_late;
    int          very;
    int          epoch_modulus;
    logic [31:0] loop;
  } chan_cfg_t;

  task automatic stage_channel(int channel, chan_cfg_t cfg);
    wr(chan_reg(channel, 'h00), 32'(cfg.slot) | (32'(cfg.modulation) << 8) | (32'(cfg.band) << 12));
    wr(chan_reg(channel, 'h04), cfg.carr_inc);
    wr(chan_reg(channel, 'h08), cfg.code_inc);
    wr(chan_reg(channel, 'h0C), 32'(cfg.early_late) | (32'(cfg.very) << 16));
    wr(chan_reg(channel, 'h10), cfg.loop);
    wr(chan_reg(channel, 'h14), 32'(cfg.epoch_modulus));
  endtask

  task automatic start_channel(int channel, longint start, int chip, logic [31:0] frac,
                               logic [1:0] want = Okay);
    wr(chan_reg(channel, 'h18), start[31:0]);
    wr(chan_reg(channel, 'h1C), 32'(start[47:32]));
    wr(chan_reg(channel, 'h20), chip);
    wr(chan_reg(channel, 'h24), frac);
    wr(chan_reg(channel, 'h28), 1, want);
  endtask

  // Generation for host slews and immediate writes
  task automatic set_cmd_gen(int channel, int gen);
    wr(chan_reg(channel, 'h34), gen & 'hFF);
  endtask

  // RF SCENE
  // Reals are converted through longint, because $rtoi stops at 31 bits
  function automatic logic [31:0] carrier_word(real hz);
    return 32'(longint'($floor(hz / SampleRate * 4294967296.0 + 0.5)));
  endfunction

  function automatic logic [31:0] code_word(real chips_per_second);
    return 32'(longint'($floor(chips_per_second / SampleRate * 4294967296.0 + 0.5)));
  endfunction

  function automatic void split_phase(real phase, output int chip, output logic [31:0] frac);
    chip = int'(longint'($floor(phase)));
    frac = 32'(longint'($floor((phase - chip) * 4294967296.0)));
  endfunction

  // Start parameters that put the prompt on the satellite's code phase at the start sample
  function automatic void truth_start(svr_rf_sat sat, int band, longint start, output int chip,
                                      output logic [31:0] frac);
    split_phase(sat.code_phase(start + 1 - longint'(DfeLatency) + rf_offset[band]), chip, frac);
  endfunction

  event tests_go;
  bit test_known = 1'b0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_clocks=%d", clock_limit));
    void'($urandom(seed));
    svr_model_init(Engines, Bands);
    sb = new(u_mem.store);
    foreach (truth_band[c]) truth_band[c] = 0;
    $display("test %s, seed %0d, %0d engines, %0d bands, FFT 2^%0d", test_name, seed, Engines, Bands, FftLog2Max);
    apply_reset(1'b1);
    ->tests_go;
    #1;
    if (!test_known) finish_test($sformatf("unknown test %s", test_name));
  end

  final if (!verdict_given) $display("TEST %s FAIL ended without a verdict", test_name);

  // Each test is its own process, which keeps the generated functions apart.
`define SVR_TEST(name) \
  initial begin : run_``name \
    @(tests_go); \
    if (test_name == `"name`") begin \
      test_known = 1'b1; \
      test_``name(); \
      finish_test(); \
    end \
  end

`include "svr_tb_cover.svh"
`include "svr_tb_tests.svh"
`include "svr_tb_tests_track.svh"
`include "svr_tb_tests_search.svh"
`include "svr_tb_tests_front.svh"
`include "svr_tb_tests_sync.svh"
`include "svr_tb_tests_ctx.svh"
`include "svr_tb_tests_targets.svh"
`include "svr_tb_tests_boc.svh"
`include "svr_tb_tests_corner.svh"
`include "svr_tb_tests_errors.svh"
`include "svr_tb_tests_burst.svh"

endmodule
