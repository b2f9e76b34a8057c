// Self-checking unit testbench of svr_host with stub units, a host model and a memory model.
module svr_host_tb;
  import svr_host_tb_pkg::*;

  parameter int CfgSel = 0;  // 0 small build, 1 default build

  localparam svr_pkg::svr_cfg_t Cfg = (CfgSel == 1) ? svr_pkg::SvrCfgDefault : svr_pkg::SvrCfgSmall;
  localparam int Engines = int'(Cfg.Engines);
  localparam int Bands = int'(Cfg.Bands);
  localparam int NumRings = 3;
  localparam int BufferSlots = 128;
  localparam int WatchdogClocks = 2_000_000;
  localparam logic [31:0] RingBaseAddr[NumRings] = '{32'h1000_0000, 32'h2000_0000, 32'h3000_0000};

  typedef svr_pkg::svr_reg_req_t reg_req_t;
  typedef svr_pkg::svr_reg_rsp_t reg_rsp_t;
  typedef svr_pkg::svr_rec_beat_t rec_beat_t;
  typedef svr_pkg::svr_event_t event_t;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;
  int unsigned cycle = 0;

  // A reset that is low from time zero has no falling edge, so it would leave every
  // asynchronously reset flop at its random start until the first clock. The resets
  // start high and fall at 1 ns instead, ahead of the first clock edge.
  initial begin
    #1;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
  end

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-LITE
  logic             s_axil_awvalid;
  logic             s_axil_awready;
  logic      [19:0] s_axil_awaddr;
  logic      [ 2:0] s_axil_awprot;
  logic             s_axil_wvalid;
  logic             s_axil_wready;
  logic      [31:0] s_axil_wdata;
  logic      [ 3:0] s_axil_wstrb;
  logic             s_axil_bvalid;
  logic             s_axil_bready;
  logic      [ 1:0] s_axil_bresp;
  logic             s_axil_arvalid;
  logic             s_axil_arready;
  logic      [19:0] s_axil_araddr;
  logic      [ 2:0] s_axil_arprot;
  logic             s_axil_rvalid;
  logic             s_axil_rready;
  logic      [31:0] s_axil_rdata;
  logic      [ 1:0] s_axil_rresp;

  // AXI4
  logic             m_axi_awvalid;
  logic             m_axi_awready;
  logic      [ 3:0] m_axi_awid;
  logic      [31:0] m_axi_awaddr;
  logic      [ 7:0] m_axi_awlen;
  logic      [ 2:0] m_axi_awsize;
  logic      [ 1:0] m_axi_awburst;
  logic      [ 3:0] m_axi_awcache;
  logic      [ 2:0] m_axi_awprot;
  logic             m_axi_wvalid;
  logic             m_axi_wready;
  logic      [63:0] m_axi_wdata;
  logic      [ 7:0] m_axi_wstrb;
  logic             m_axi_wlast;
  logic             m_axi_bvalid;
  logic             m_axi_bready;
  logic      [ 3:0] m_axi_bid;
  logic      [ 1:0] m_axi_bresp;

  logic             irq;

  // UNIT PORTS, STREAMS AND EVENTS
  logic             unit_req_valid [NumUnits];
  logic             unit_req_ready [NumUnits];
  reg_req_t         unit_req       [NumUnits];
  logic             unit_rsp_valid [NumUnits];
  logic             unit_rsp_ready [NumUnits];
  reg_rsp_t         unit_rsp       [NumUnits];
  logic             rec_valid      [NumRings];
  logic             rec_ready      [NumRings];
  rec_beat_t        rec_beat       [NumRings];
  logic      [ 6:0] rec_drop       [NumRings];
  event_t           events;

  // DESIGN
  svr_host #(
      .Cfg(Cfg)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .irq_o           (irq),
      .unit_req_valid_o(unit_req_valid),
      .unit_req_ready_i(unit_req_ready),
      .unit_req_o      (unit_req),
      .unit_rsp_valid_i(unit_rsp_valid),
      .unit_rsp_ready_o(unit_rsp_ready),
      .unit_rsp_i      (unit_rsp),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_beat_i      (rec_beat),
      .rec_drop_i      (rec_drop),
      .event_i         (events)
  );

  // BUS MODELS
  svr_axil_host #(
      .AddrW(20)
  ) u_host (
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

  svr_axi_mem #(
      .IdW(4)
  ) u_mem (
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

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_stub
    svr_host_unit_stub #(
        .Unit   (unit),
        .Engines(Engines),
        .Bands  (Bands)
    ) u_stub (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid_i(unit_req_valid[unit]),
        .req_ready_o(unit_req_ready[unit]),
        .req_i      (unit_req[unit]),
        .rsp_valid_o(unit_rsp_valid[unit]),
        .rsp_ready_i(unit_rsp_ready[unit]),
        .rsp_o      (unit_rsp[unit])
    );
  end

  // CHECK BOOKKEEPING
  svr_ring_sb  sb;
  int unsigned fails = 0;

  function automatic void fail(string text);
    fails++;
    $display("ERROR [%0d] %s", cycle, text);
  endfunction

  function automatic int unsigned stub_accesses();
    return g_stub[0].u_stub.accesses + g_stub[1].u_stub.accesses + g_stub[2].u_stub.accesses +
        g_stub[3].u_stub.accesses + g_stub[4].u_stub.accesses + g_stub[5].u_stub.accesses;
  endfunction

  // REGISTER ACCESS
  task automatic write_reg(logic [19:0] addr, logic [31:0] data, logic [1:0] expect_resp = RespOkay,
                           logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    u_host.write32(addr, data, strb, resp);
    if (resp !== expect_resp)
      fail($sformatf("write %h: response %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic read_reg(logic [19:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = RespOkay);
    logic [1:0] resp;
    u_host.read32(addr, data, resp);
    if (resp !== expect_resp)
      fail($sformatf("read %h: response %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic expect_reg(logic [19:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("read %h: %h, expected %h", addr, data & mask, value & mask));
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // RECORD SOURCES
  int unsigned produced           [NumRings];
  int unsigned longest_wait       [NumRings];  // clocks a first beat waited for ready
  int          gap_max            [NumRings] = '{8, 8, 8};
  int          bubble_pct = 0;
  int          drop_pct = 0;  // records a source drops upstream instead of sending
  int unsigned dropped_upstream[NumRings];
  bit          sources_run = 1'b0;
  int unsigned sources_busy = 0;

  function automatic bit [1023:0] make_record(int ring);
    bit [1023:0] data;
    for (int word = 0; word < 32; word++) data[32*word+:32] = $urandom;
    if (ring != 0) data[1023:512] = '0;
    data[3:0]   = 4'(ring + 1);
    data[47:32] = '0;
    data[63:48] = 16'(produced[ring]);
    return data;
  endfunction

  // Sends one record. Returns early, without the record, when reset hits.
  task automatic send_record(int ring);
    bit [1023:0] data = make_record(ring);
    int beats = RingBeats[ring];
    int waited = 0;
    sb.expect_record(ring, data, beats * 16);
    produced[ring]++;
    for (int beat = 0; beat < beats; beat++) begin
      while (beat != 0 && $urandom_range(
          99
      ) < bubble_pct) begin
        rec_valid[ring] <= 1'b0;
        @(posedge clk);
        if (!rst_n) return;
      end
      rec_valid[ring]     <= 1'b1;
      rec_beat[ring].data <= data[128*beat+:128];
      rec_beat[ring].last <= beat == beats - 1;
      do begin
        @(posedge clk);
        if (!rst_n) begin
          rec_valid[ring] <= 1'b0;
          return;
        end
        if (beat == 0 && !rec_ready[ring]) waited++;
      end while (!rec_ready[ring]);
    end
    rec_valid[ring] <= 1'b0;
    if (waited > int'(longest_wait[ring])) longest_wait[ring] = waited;
  endtask

  // Drops a few records upstream in one clock. They count as produced and
  // must show up in the ring's LOST.
  task automatic drop_records(int ring);
    int count = $urandom_range(1, (ring == 1) ? 48 : 4);
    for (int k = 0; k < count; k++) begin
      sb.expect_record(ring, make_record(ring), RingBeats[ring] * 16);
      produced[ring]++;
    end
    dropped_upstream[ring] += count;
    rec_drop[ring] <= 7'(count);
    @(posedge clk);
    rec_drop[ring] <= '0;
  endtask

  task automatic source(int ring, int count);
    sources_busy++;
    for (int index = 0; index < count && rst_n; index++) begin
      if ($urandom_range(99) < drop_pct) drop_records(ring);
      send_record(ring);
      if (gap_max[ring] > 0) repeat ($urandom_range(gap_max[ring])) @(posedge clk);
    end
    sources_busy--;
  endtask

  task automatic sources(int dump_count, int meas_count, int acq_count);
    fork
      source(0, dump_count);
      source(1, meas_count);
      source(2, acq_count);
    join
  endtask

  // RING CONSUMER
  // Plays firmware. It hands what was published to the scoreboard, frees the
  // entries and re-enables a ring stopped by an error.
  bit                 consume              [NumRings] = '{1'b1, 1'b1, 1'b1};
  bit                 consumer_run = 1'b0;
  bit                 consumer_busy = 1'b0;
  bit                 auto_resume = 1'b1;
  int unsigned        error_stops          [NumRings];
  logic        [31:0] seen_wr              [NumRings];
  logic        [15:0] seen_lost_field      [NumRings];

  function automatic logic [31:0] record_addr(int ring, logic [31:0] index, int size_log2);
    int unsigned entries = (32'd1 << size_log2) / (RingBeats[ring] * 16);
    return RingBaseAddr[ring] + (index % entries) * RingBeats[ring] * 16;
  endfunction

  int ring_size_log2[NumRings] = '{12, 12, 12};

  task automatic drain_ring(int ring);
    logic [31:0] wr;
    logic [31:0] lost;
    logic [31:0] status;
    logic [ 1:0] resp;
    u_host.read32(ring_reg(ring, RingWrIndex), wr, resp);
    if (resp != RespOkay) return;
    u_host.read32(ring_reg(ring, RingLost), lost, resp);
    if (resp != RespOkay) return;

    // The lost field of each record never falls and never runs ahead of LOST.
    for (logic [31:0] index = seen_wr[ring]; index != wr; index++) begin
      logic [15:0] field = u_mem.peek64(record_addr(ring, index, ring_size_log2[ring])) [47:32];
      if (16'(field - seen_lost_field[ring]) > 16'(lost[15:0] - seen_lost_field[ring]))
        fail($sformatf(
             "ring %0d record %0d carries lost %0d, previous %0d, LOST %0d",
             ring,
             index,
             field,
             seen_lost_field[ring],
             lost
             ));
      seen_lost_field[ring] = field;
    end
    seen_wr[ring] = wr;
    sb.check_published(ring, wr, lost);

    if (consume[ring]) begin
      u_host.write32(ring_reg(ring, RingRdIndex), wr, 4'hF, resp);
    end
    u_host.read32(ring_reg(ring, RingStatus), status, resp);
    if (resp == RespOkay && status[0] && auto_resume) begin
      error_stops[ring]++;
      repeat ($urandom_range(50)) @(posedge clk);
      u_host.write32(ring_reg(ring, RingCtrl), 32'h1, 4'hF, resp);
    end
  endtask

  task automatic consumer();
    consumer_busy = 1'b1;
    while (consumer_run && rst_n) begin
      for (int ring = 0; ring < NumRings; ring++) drain_ring(ring);
      repeat ($urandom_range(20)) @(posedge clk);
    end
    consumer_busy = 1'b0;
  endtask

  task automatic start_consumer();
    consumer_run = 1'b1;
    fork
      consumer();
    join_none
    @(posedge clk);
  endtask

  task automatic stop_consumer();
    consumer_run = 1'b0;
    wait (!consumer_busy);
  endtask

  // RING SETUP
  task automatic setup_ring(int ring, int size_log2, bit enable = 1'b1);
    write_reg(ring_reg(ring, RingCtrl), 32'h0);
    write_reg(ring_reg(ring, RingBase), RingBaseAddr[ring]);
    write_reg(ring_reg(ring, RingSize), 32'(size_log2));
    ring_size_log2[ring] = size_log2;
    begin
      logic [31:0] wr;
      logic [31:0] lost;
      read_reg(ring_reg(ring, RingWrIndex), wr);
      read_reg(ring_reg(ring, RingLost), lost);
      write_reg(ring_reg(ring, RingRdIndex), wr);
      sb.set_ring(ring, RingBaseAddr[ring], 32'd1 << size_log2, RingBeats[ring] * 16);
      sb.published[ring] = wr;
      sb.lost[ring] = lost;
      seen_wr[ring] = wr;
      seen_lost_field[ring] = lost[15:0];
    end
    if (enable) write_reg(ring_reg(ring, RingCtrl), 32'h1);
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    int polls = 0;
    wait (sources_busy == 0);
    for (int ring = 0; ring < NumRings; ring++) begin
      do begin
        read_reg(ring_reg(ring, RingStatus), status);
        polls++;
        if (polls > 20000) begin
          fail($sformatf("ring %0d never became idle", ring));
          return;
        end
      end while (!status[1]);
    end
  endtask

  task automatic final_drain();
    for (int ring = 0; ring < NumRings; ring++) drain_ring(ring);
  endtask

  task automatic check_accounting(string phase);
    int unsigned errors_seen = sb.errors;
    void'(sb.final_check());
    if (sb.errors != errors_seen)
      fail($sformatf("%s: scoreboard found %0d errors", phase, sb.errors - errors_seen));
  endtask

  // RESET
  task automatic apply_reset(bit with_memory);
    @(posedge clk);
    rst_n <= 1'b0;
    if (with_memory) mem_rst_n <= 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      rec_valid[ring] <= 1'b0;
      rec_drop[ring]  <= '0;
    end
    events <= '0;
    clocks(5);
    rst_n     <= 1'b1;
    mem_rst_n <= 1'b1;
  endtask

  // For the two clocks after reset no ready may rise, and then they must.
  int unsigned since_release = 0;
  always @(posedge clk) begin
    if (!rst_n) since_release <= 0;
    else since_release <= since_release + 1;
  end

  always @(posedge clk) begin
    if (rst_n && since_release < 2) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || m_axi_bready || irq)
        fail("a ready or the interrupt rose within two clocks of reset");
      foreach (rec_ready[ring])
      if (rec_ready[ring]) fail("a record stream was taken within two clocks of reset");
    end
    if (rst_n && since_release == 2 && !(s_axil_awready && s_axil_wready && s_axil_arready && m_axi_bready))
      fail("ports did not open on the third clock after reset");
    if (!rst_n && (s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || irq))
      fail("a valid or the interrupt is high during reset");
  end

  // Access issued in the first cycle after reset, while the ports are still closed
  task automatic first_cycle_access();
    logic [31:0] data;
    logic [1:0] resp;
    int saved_gap = u_host.max_gap;
    u_host.max_gap = 0;
    wait (!rst_n);
    wait (rst_n);
    u_host.read32(RegId, data, resp);
    if (resp != RespOkay || data != 32'h5356_524E)
      fail($sformatf("first access after reset: response %0d data %h", resp, data));
    u_host.write32(RegIrqEnable, 32'h0000_0ABC, 4'hF, resp);
    if (resp != RespOkay) fail("first write after reset refused");
    u_host.max_gap = saved_gap;
    expect_reg(RegIrqEnable, 32'h0000_0ABC);
    write_reg(RegIrqEnable, 32'h0);
  endtask

  // TESTS
  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] shadow[logic [19:0]];
    int unsigned accesses_seen;
    logic [19:0] unmapped[$] = '{
        20'h0000C,
        20'h0001C,
        20'h00024,
        20'h000FC,
        20'h001C0,
        20'h001FC,
        20'h00128,
        20'h0013C,
        20'h06800,
        20'h07FFC,
        20'h0C000,
        20'h0FFFC,
        20'h20000,
        20'hFFFFC,
        20'h00001,
        20'h02002,
        20'h08003
    };

    // identity
    expect_reg(RegId, 32'h5356_524E);
    expect_reg(RegVersion, 32'h0001_0000);
    expect_reg(RegBuild, 32'(Engines) | (32'(Bands) << 8) | (32'(Cfg.FftLog2Max) << 16));

    // read-write with byte strobes
    write_reg(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'h0000_0FFF);
    write_reg(RegIrqEnable, 32'h0000_0000, RespOkay, 4'b0001);
    expect_reg(RegIrqEnable, 32'h0000_0F00);
    write_reg(RegIrqEnable, 32'h0000_0000, RespOkay, 4'b0000);
    expect_reg(RegIrqEnable, 32'h0000_0F00);
    write_reg(RegIrqEnable, 32'h0);

    // unmapped addresses never reach a unit
    accesses_seen = stub_accesses();
    foreach (unmapped[index]) begin
      read_reg(unmapped[index], data, RespSlvErr);
      if (data != 0) fail($sformatf("unmapped read %h returned %h", unmapped[index], data));
      write_reg(unmapped[index], $urandom, RespSlvErr);
    end
    if (stub_accesses() != accesses_seen) fail("an unmapped access reached a unit");

    // ring registers
    for (int ring = 0; ring < NumRings; ring++) begin
      expect_reg(ring_reg(ring, RingRecSize), 32'(RingBeats[ring] * 16));
      expect_reg(ring_reg(ring, RingSize), 32'd12);
      expect_reg(ring_reg(ring, RingStatus), 32'h2);
      write_reg(ring_reg(ring, RingSize), 32'd11, RespSlvErr);
      write_reg(ring_reg(ring, RingSize), 32'd25, RespSlvErr);
      write_reg(ring_reg(ring, RingSize), 32'd16);
      expect_reg(ring_reg(ring, RingSize), 32'd16);
      write_reg(ring_reg(ring, RingWrIndex), 32'h5, RespOkay);
      expect_reg(ring_reg(ring, RingWrIndex), 32'h0);
      write_reg(ring_reg(ring, RingLost), 32'h5);
      expect_reg(ring_reg(ring, RingLost), 32'h0);
      write_reg(ring_reg(ring, RingCtrl), 32'h1);
      write_reg(ring_reg(ring, RingBase), 32'h4000_0000, RespSlvErr);
      write_reg(ring_reg(ring, RingSize), 32'd13, RespSlvErr);
      write_reg(ring_reg(ring, RingCtrl), 32'h0);
      write_reg(ring_reg(ring, RingBase), 32'h4000_0000);
      write_reg(ring_reg(ring, RingBase), 32'h0000_0012, RespOkay, 4'b0001);
      expect_reg(ring_reg(ring, RingBase), 32'h4000_0012);
      write_reg(ring_reg(ring, RingThreshold), 32'hABCD_1234);
      expect_reg(ring_reg(ring, RingThreshold), 32'h0000_1234);
      write_reg(ring_reg(ring, RingTimeout), 32'h0000_5600, RespOkay, 4'b0010);
      expect_reg(ring_reg(ring, RingTimeout), 32'h0000_5600);
      write_reg(ring_reg(ring, RingRdIndex), 32'h1234_5678);
      expect_reg(ring_reg(ring, RingRdIndex), 32'h1234_5678);
      write_reg(ring_reg(ring, RingRdIndex), 32'h0);
      write_reg(ring_reg(ring, RingThreshold), 32'h0);
      write_reg(ring_reg(ring, RingTimeout), 32'h0);
      write_reg(ring_reg(ring, RingSize), 32'd12);
    end

    // channels and bands the build lacks read as zero and refuse writes
    accesses_seen = stub_accesses();
    if (3 * Engines < 64) begin
      for (int channel = 3 * Engines; channel < 64; channel += 7) begin
        logic [19:0] addr = 20'h08000 + 20'(channel) * 20'h100 + 20'($urandom_range(63) * 4);
        read_reg(addr, data);
        if (data != 0) fail($sformatf("absent channel read %h returned %h", addr, data));
        write_reg(addr, $urandom, RespSlvErr);
      end
    end
    for (int band = Bands; band < 16; band += 3) begin
      logic [19:0] addr = 20'h02000 + 20'(band) * 20'h100 + 20'($urandom_range(63) * 4);
      read_reg(addr, data);
      if (data != 0) fail($sformatf("absent band read %h returned %h", addr, data));
      write_reg(addr, $urandom, RespSlvErr);
    end
    if (stub_accesses() != accesses_seen)
      fail("an access to an absent channel or band reached a unit");

    // unit routing, in every AW and W order, with random strobes
    for (int order = 0; order < 4; order++) begin
      u_host.order = order;
      for (int access = 0; access < 150; access ++) begin
        logic [19:0] addr;
        int who;
        do begin
          unique case ($urandom_range(
              5
          ))
            0: addr = 20'h01000 + 20'($urandom_range(1023) * 4);
            1: addr = 20'h02000 + 20'($urandom_range(1023) * 4);
            2: addr = 20'h03000 + 20'($urandom_range(2047) * 4);
            3: addr = 20'h05000 + 20'($urandom_range(2047) * 4);
            4: addr = 20'h08000 + 20'($urandom_range(4095) * 4);
            default: addr = 20'h10000 + 20'($urandom_range(16383) * 4);
          endcase
          if ($urandom_range(15) == 0) addr[11:0] = 12'hFFC;
          who = owner(addr, Engines, Bands);
        end while (who < 0);
        accesses_seen = g_stub[0].u_stub.accesses;
        if ($urandom_range(1)) begin
          logic [31:0] value = $urandom;
          logic [ 3:0] strb = 4'($urandom);
          logic [31:0] old_value = shadow.exists(addr) ? shadow[addr] : 32'h0;
          if (addr[11:0] == 12'hFFC) begin
            write_reg(addr, value, RespSlvErr, strb);
          end else begin
            write_reg(addr, value, RespOkay, strb);
            for (int lane = 0; lane < 4; lane++)
            if (strb[lane]) old_value[8*lane+:8] = value[8*lane+:8];
            shadow[addr] = old_value;
          end
        end else if (addr[11:0] == 12'hFFC) begin
          read_reg(addr, data, RespSlvErr);
        end else begin
          read_reg(addr, data);
          if (data !== (shadow.exists(addr) ? shadow[addr] : 32'h0))
            fail($sformatf(
                 "unit read %h: %h, expected %h",
                 addr,
                 data,
                 shadow.exists(
                     addr
                 ) ? shadow[addr] : 32'h0
                 ));
        end
      end
    end
    u_host.order = 3;

    // reads racing writes to the same registers
    fork
      for (int access = 0; access < 100; access ++) begin
        write_reg(20'h03000 + 20'(access % 8) * 4, 32'(access));
      end
      for (int access = 0; access < 100; access ++) begin
        read_reg(20'h03000 + 20'(access % 8) * 4, data);
      end
    join
    for (int word = 0; word < 8; word++)
      expect_reg(20'h03000 + 20'(word) * 4, 32'(word < 4 ? 96 + word : 88 + word));
  endtask

  task automatic test_wrap();
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    start_consumer();
    gap_max = '{60, 30, 30};
    sources(150, 300, 300);
    wait_idle();
    stop_consumer();
    final_drain();
    check_accounting("wrap");
    for (int ring = 0; ring < NumRings; ring++)
      if (sb.published_total[ring] < produced[ring] / 2)
        fail($sformatf(
             "ring %0d published only %0d of %0d", ring, sb.published_total[ring], produced[ring]));
  endtask

  task automatic test_full_ring();
    logic [31:0] data;
    logic [31:0] wr_start;
    logic [31:0] lost_start;
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    read_reg(ring_reg(1, RingWrIndex), wr_start);
    read_reg(ring_reg(1, RingLost), lost_start);
    write_reg(RegIrqStatus, 32'hFFF);
    gap_max = '{4, 0, 4};
    sources(0, 100, 0);
    wait_idle();
    expect_reg(ring_reg(1, RingWrIndex), wr_start + 32'd64);
    expect_reg(ring_reg(1, RingLost), lost_start + 32'd36);
    expect_reg(ring_reg(1, RingStatus), 32'h6);
    expect_reg(RegIrqStatus, 32'(1) << IrqLost, 32'(1) << IrqLost);
    final_drain();
    sources(10, 20, 10);
    wait_idle();
    final_drain();
    expect_reg(ring_reg(1, RingLost), lost_start + 32'd36);
    expect_reg(ring_reg(1, RingWrIndex), wr_start + 32'd84);
    check_accounting("full ring");
    write_reg(RegIrqStatus, 32'hFFF);
    read_reg(RegIrqStatus, data);
  endtask

  task automatic test_full_buffer();
    logic [31:0] lost_total = 0;
    logic [31:0] lost;
    for (int ring = 0; ring < NumRings; ring++) begin
      setup_ring(ring, 16);
      read_reg(ring_reg(ring, RingLost), lost);
      lost_total -= lost;
    end
    u_mem.stall_pct = 100;
    gap_max = '{0, 0, 0};
    bubble_pct = 0;
    longest_wait = '{0, 0, 0};
    sources(100, 100, 60);
    for (int ring = 0; ring < NumRings; ring++) begin
      read_reg(ring_reg(ring, RingLost), lost);
      lost_total += lost;
    end
    if (lost_total != 260 - BufferSlots)
      fail($sformatf("full buffer lost %0d records, expected %0d", lost_total, 260 - BufferSlots));
    if (longest_wait[0] > 4) fail($sformatf("dump stream waited %0d clocks", longest_wait[0]));
    for (int ring = 1; ring < NumRings; ring++)
      if (longest_wait[ring] > 20)
        fail($sformatf("stream %0d waited %0d clocks", ring, longest_wait[ring]));
    $display("longest first-beat waits: %0d %0d %0d clocks", longest_wait[0], longest_wait[1],
             longest_wait[2]);
    u_mem.stall_pct = 10;
    wait_idle();
    final_drain();
    check_accounting("full buffer");
  endtask

  task automatic test_axi_errors();
    int unsigned first = u_mem.accepted;
    logic [31:0] data;
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    write_reg(RegError, 32'h1F);
    write_reg(RegIrqStatus, 32'hFFF);
    u_mem.stall_pct = 40;
    u_mem.fail_burst(first + 12, RespSlvErr);
    u_mem.fail_burst(first + 13, RespSlvErr);
    u_mem.fail_burst(first + 40, RespDecErr);
    u_mem.fail_burst(first + 90, RespSlvErr);
    u_mem.fail_burst(first + 150, RespDecErr);
    start_consumer();
    gap_max = '{6, 10, 10};
    bubble_pct = 10;
    sources(120, 120, 120);
    wait_idle();
    stop_consumer();
    final_drain();
    bubble_pct = 0;
    u_mem.clear_failures();
    u_mem.stall_pct = 0;
    if (error_stops[0] + error_stops[1] + error_stops[2] == 0)
      fail("no ring stopped on an error response");
    expect_reg(RegError, 32'h1, 32'h1);
    expect_reg(RegIrqStatus, 32'(1) << IrqRingError, 32'(1) << IrqRingError);
    check_accounting("axi errors");
    $display("error stops per ring: %0d %0d %0d", error_stops[0], error_stops[1], error_stops[2]);
    write_reg(RegError, 32'h1);
    expect_reg(RegError, 32'h0);
    read_reg(RegIrqStatus, data);
  endtask

  // An error stop holds the ring until software re-enables it, with drops counted meanwhile.
  task automatic test_error_stop();
    logic [31:0] wr;
    logic [31:0] lost;
    logic [31:0] field;
    logic [31:0] wr_start;
    logic [31:0] lost_start;
    logic [31:0] failing;
    auto_resume = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    read_reg(ring_reg(2, RingWrIndex), wr_start);
    read_reg(ring_reg(2, RingLost), lost_start);
    failing = record_addr(2, wr_start + 8, 12);
    u_mem.stall_pct = 0;
    u_mem.fail_range(failing, failing + 64, RespSlvErr);
    gap_max = '{0, 0, 0};
    sources(0, 0, 12);
    wait_idle();
    expect_reg(ring_reg(2, RingWrIndex), wr_start + 32'd8);
    expect_reg(ring_reg(2, RingCtrl), 32'h0);
    expect_reg(ring_reg(2, RingStatus), 32'h3);
    read_reg(ring_reg(2, RingLost), lost);
    if (lost != lost_start + 4)
      fail($sformatf("error stop counted %0d lost, expected 4", lost - lost_start));
    sources(0, 0, 3);
    expect_reg(ring_reg(2, RingLost), lost_start + 32'd7);
    u_mem.clear_failures();
    final_drain();
    write_reg(ring_reg(2, RingCtrl), 32'h1);
    expect_reg(ring_reg(2, RingStatus), 32'h2);
    sources(0, 0, 2);
    wait_idle();
    read_reg(ring_reg(2, RingWrIndex), wr);
    if (wr != wr_start + 10)
      fail($sformatf("ring 2 resumed to WR_INDEX %0d, expected %0d", wr, wr_start + 10));
    field = 32'(u_mem.peek64(failing) [47:32]);
    if (field != 32'(16'(lost_start + 7)))
      fail($sformatf(
           "first record after the error stop carries lost %0d, expected %0d", field, lost_start + 7
           ));
    final_drain();
    check_accounting("error stop");
    auto_resume = 1'b1;
  endtask

  // Records dropped by their producers count in LOST and raise IRQ_STATUS[7],
  // alone and together with drops of a full ring and a disabled ring.
  task automatic test_upstream_drops();
    logic [31:0] lost;
    logic [31:0] lost_start;
    logic [31:0] data;
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    write_reg(RegIrqStatus, 32'hFFF);

    // One drop on an idle ring
    read_reg(ring_reg(1, RingLost), lost_start);
    drop_records(1);
    clocks(4);
    read_reg(ring_reg(1, RingLost), lost);
    if (lost - lost_start != dropped_upstream[1])
      fail($sformatf("upstream drop of %0d records raised LOST by %0d", dropped_upstream[1],
                     lost - lost_start));
    expect_reg(RegIrqStatus, 32'(1) << IrqLost, 32'(1) << IrqLost);
    write_reg(RegIrqStatus, 32'hFFF);

    // Traffic with drops, first with the consumer running, then with full rings
    drop_pct = 20;
    gap_max = '{10, 10, 10};
    start_consumer();
    sources(60, 60, 60);
    stop_consumer();
    gap_max = '{0, 0, 0};
    sources(40, 80, 80);
    write_reg(ring_reg(2, RingCtrl), 32'h0);
    sources(5, 5, 10);
    write_reg(ring_reg(2, RingCtrl), 32'h1);
    drop_pct = 0;
    wait_idle();
    final_drain();
    start_consumer();
    sources(10, 10, 10);
    wait_idle();
    stop_consumer();
    final_drain();
    check_accounting("upstream drops");
    $display("records dropped upstream: %0d %0d %0d", dropped_upstream[0], dropped_upstream[1],
             dropped_upstream[2]);
    read_reg(RegIrqStatus, data);
    write_reg(RegIrqStatus, 32'hFFF);
  endtask

  task automatic pulse_event(int which);
    @(posedge clk);
    unique case (which)
      0: events.search_done <= 1'b1;
      1: events.slip <= 2'b01;
      2: events.overrun <= 1'b1;
      3: events.stale_write <= 1'b1;
      4: events.saturation <= 1'b1;
      5: events.tic <= 1'b1;
      default: events.search_refused <= 1'b1;
    endcase
    @(posedge clk);
    events <= '0;
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    int fired_at;
    int irq_bit[7] = '{
        IrqSearchDone,
        IrqSlip,
        IrqChannelError,
        IrqChannelError,
        IrqChannelError,
        IrqTic,
        -1
    };
    int error_bit[7] = '{-1, -1, 1, 2, 4, -1, 3};
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    write_reg(RegIrqStatus, 32'hFFF);
    write_reg(RegError, 32'h1F);
    write_reg(RegIrqEnable, 32'hFFF);
    clocks(4);
    if (irq) fail("interrupt high with nothing pending");

    // unit events
    for (int which = 0; which < 7; which++) begin
      pulse_event(which);
      clocks(3);
      read_reg(RegIrqStatus, data);
      if (irq_bit[which] >= 0 && data != (32'(1) << irq_bit[which]))
        fail($sformatf("event %0d: IRQ_STATUS %h", which, data));
      if (irq_bit[which] < 0 && data != 0)
        fail($sformatf("refused search raised IRQ_STATUS %h", data));
      if (irq != (irq_bit[which] >= 0)) fail($sformatf("event %0d: irq_o %0d", which, irq));
      read_reg(RegError, data);
      if (error_bit[which] >= 0 && data != (32'(1) << error_bit[which]))
        fail($sformatf("event %0d: ERROR %h", which, data));
      write_reg(RegIrqStatus, data | 32'hFFF);
      write_reg(RegError, 32'h1F);
      clocks(2);
      if (irq) fail("interrupt still high after the status was cleared");
    end

    // the enable masks the output but not the status
    write_reg(RegIrqEnable, 32'h0);
    pulse_event(5);
    clocks(3);
    if (irq) fail("masked source raised the interrupt");
    expect_reg(RegIrqStatus, 32'(1) << IrqTic);
    write_reg(RegIrqEnable, 32'(1) << IrqTic);
    clocks(2);
    if (!irq) fail("enabling a pending source did not raise the interrupt");
    write_reg(RegIrqStatus, 32'(1) << IrqTic);
    write_reg(RegIrqEnable, 32'hFFF);

    // a source that fires with the clearing write keeps its bit
    fork
      write_reg(RegIrqStatus, 32'(1) << IrqTic);
      begin
        // Events are registered once inside, so the pulse goes out in the
        // cycle before the write reaches the register file.
        @(negedge clk);
        while (!(dut.req_valid && !dut.decoded_q && dut.req.write && dut.req.addr == RegIrqStatus)) begin
          @(negedge clk);
        end
        events.tic = 1'b1;
        @(negedge clk);
        events.tic = 1'b0;
      end
    join
    if (!tic_cleared_with_fire) fail("the TIC pulse missed the clearing write");
    expect_reg(RegIrqStatus, 32'(1) << IrqTic);
    write_reg(RegIrqStatus, 32'hFFF);

    // threshold, fired by the publish that leaves three unread
    write_reg(ring_reg(1, RingThreshold), 32'd3);
    sources(0, 2, 0);
    wait_idle();
    clocks(10);
    expect_reg(RegIrqStatus, 32'h0, 32'(1) << (IrqThreshold0 + 1));
    expect_reg(RegIrqRaw, 32'h0, 32'(1) << (IrqThreshold0 + 1));
    sources(0, 1, 0);
    wait_idle();
    clocks(10);
    expect_reg(RegIrqStatus, 32'(1) << (IrqThreshold0 + 1), 32'(1) << (IrqThreshold0 + 1));
    expect_reg(RegIrqRaw, 32'(1) << (IrqThreshold0 + 1), 32'(1) << (IrqThreshold0 + 1));
    if (!irq) fail("threshold did not raise the interrupt");
    final_drain();
    write_reg(ring_reg(1, RingThreshold), 32'd0);
    write_reg(RegIrqStatus, 32'hFFF);

    // timeout after 1,024 clocks with one unread record
    consume[2] = 1'b0;
    write_reg(ring_reg(2, RingTimeout), 32'd1);
    sources(0, 0, 1);
    wait_idle();
    fired_at = -1;
    for (int wait_clock = 0; wait_clock < 1200; wait_clock++) begin
      @(posedge clk);
      if (dut.u_regs.irq_status_q[IrqTimeout0+2] && fired_at < 0) fired_at = wait_clock;
    end
    if (fired_at < 900 || fired_at > 1100)
      fail($sformatf("timeout fired after %0d clocks", fired_at));
    expect_reg(RegIrqRaw, 32'(1) << (IrqTimeout0 + 2), 32'(1) << (IrqTimeout0 + 2));
    consume[2] = 1'b1;
    final_drain();
    write_reg(ring_reg(2, RingTimeout), 32'd0);
    clocks(4);
    expect_reg(RegIrqRaw, 32'h0, 32'(1) << (IrqTimeout0 + 2));
    write_reg(RegIrqStatus, 32'hFFF);

    // record lost from a disabled ring
    read_reg(ring_reg(0, RingLost), data);
    write_reg(ring_reg(0, RingCtrl), 32'h0);
    sources(1, 0, 0);
    clocks(10);
    expect_reg(RegIrqStatus, 32'(1) << IrqLost);
    expect_reg(ring_reg(0, RingLost), data + 32'd1);
    write_reg(ring_reg(0, RingCtrl), 32'h1);

    // ring error
    write_reg(RegIrqStatus, 32'hFFF);
    u_mem.fail_burst(u_mem.accepted, RespDecErr);
    sources(1, 0, 0);
    wait_idle();
    clocks(10);
    expect_reg(RegIrqStatus, 32'(1) << IrqRingError, 32'(1) << IrqRingError);
    expect_reg(RegIrqRaw, 32'(1) << IrqRingError, 32'(1) << IrqRingError);
    expect_reg(RegError, 32'h1);
    if (!irq) fail("ring error did not raise the interrupt");
    u_mem.clear_failures();
    final_drain();
    write_reg(ring_reg(0, RingCtrl), 32'h1);
    expect_reg(RegIrqRaw, 32'h0, 32'(1) << IrqRingError);
    write_reg(RegIrqStatus, 32'hFFF);
    write_reg(RegError, 32'h1F);
    write_reg(RegIrqEnable, 32'h0);
    check_accounting("interrupts");
  endtask

  // Reset in mid-burst, with the memory port reset alongside.
  task automatic test_reset_burst();
    int waited = 0;
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    u_mem.stall_pct = 50;
    start_consumer();
    gap_max = '{2, 4, 4};
    fork
      sources(60, 60, 60);
    join_none
    do begin
      @(posedge clk);
      waited++;
    end while (!(m_axi_wvalid && !m_axi_wlast && cycle % 7 == 0 && waited > 300) &&
               sources_busy != 0);
    if (!(m_axi_wvalid && !m_axi_wlast))
      fail("traffic ended before a reset point inside a burst was found");
    consumer_run = 1'b0;
    fork
      apply_reset(1'b1);
      first_cycle_access();
    join
    wait (sources_busy == 0);
    wait (!consumer_busy);
    u_mem.stall_pct = 20;
    for (int ring = 0; ring < NumRings; ring++) begin
      expect_reg(ring_reg(ring, RingWrIndex), 32'h0);
      expect_reg(ring_reg(ring, RingLost), 32'h0);
      setup_ring(ring, 12);
    end
    start_consumer();
    gap_max = '{10, 10, 10};
    sources(40, 40, 40);
    wait_idle();
    stop_consumer();
    final_drain();
    check_accounting("reset in a burst");
  endtask

  // Reset of the block alone after the writer was quiesced.
  task automatic test_reset_quiesced();
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    u_mem.stall_pct = 50;
    start_consumer();
    gap_max = '{2, 4, 4};
    sources(40, 40, 40);
    for (int ring = 0; ring < NumRings; ring++) write_reg(ring_reg(ring, RingCtrl), 32'h0);
    wait_idle();
    stop_consumer();
    final_drain();
    check_accounting("before the quiesced reset");
    if (u_mem.wait_data.size() != 0 || u_mem.wait_resp.size() != 0 || m_axi_bvalid)
      fail("memory still holds bursts after every ring went idle");
    fork
      apply_reset(1'b0);
      first_cycle_access();
    join
    for (int ring = 0; ring < NumRings; ring++) setup_ring(ring, 12);
    start_consumer();
    sources(30, 30, 30);
    wait_idle();
    stop_consumer();
    final_drain();
    check_accounting("after the quiesced reset");
  endtask

  // ACCESS ORDER
  // The register port serves accesses in the order their phases completed,
  // with a write first when a write and a read complete together.
  bit          order_write                  [$];
  int unsigned aw_taken = 0;
  int unsigned w_taken = 0;
  bit          tic_cleared_with_fire = 1'b0;

  always @(posedge clk) begin
    int unsigned paired_before;
    int unsigned paired_after;
    bit          expect_write;
    if (!rst_n) begin
      order_write.delete();
      aw_taken = 0;
      w_taken  = 0;
    end else begin
      paired_before = aw_taken < w_taken ? aw_taken : w_taken;
      if (s_axil_awvalid && s_axil_awready) aw_taken++;
      if (s_axil_wvalid && s_axil_wready) w_taken++;
      paired_after = aw_taken < w_taken ? aw_taken : w_taken;
      if (paired_after != paired_before) order_write.push_back(1'b1);
      if (s_axil_arvalid && s_axil_arready) order_write.push_back(1'b0);
      if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
        if (order_write.size() == 0) begin
          fail("register response without a request");
        end else begin
          expect_write = order_write.pop_front();
          if (expect_write != s_axil_bvalid)
            fail($sformatf(
                 "register port answered a %0s out of order", s_axil_bvalid ? "write" : "read"));
        end
      end
    end
    if (rst_n && dut.u_regs.write && dut.u_regs.offset == 12'h010 && dut.u_regs.irq_fire[IrqTic])
      tic_cleared_with_fire = 1'b1;
  end

  // MAIN
  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new(u_mem.store);
    events = '0;
    foreach (rec_valid[ring]) begin
      rec_valid[ring] = 1'b0;
      rec_beat[ring]  = '0;
      rec_drop[ring]  = '0;
      produced[ring]  = 0;
      dropped_upstream[ring] = 0;
    end
    u_host.timeout = 100000;

    fork
      first_cycle_access();
    join_none
    clocks(3);
    rst_n     <= 1'b1;
    mem_rst_n <= 1'b1;
    clocks(200);

    if (test_name inside {"all", "registers"}) test_registers();
    if (test_name inside {"all", "wrap"}) test_wrap();
    if (test_name inside {"all", "full_ring"}) test_full_ring();
    if (test_name inside {"all", "full_buffer"}) test_full_buffer();
    if (test_name inside {"all", "axi_errors"}) test_axi_errors();
    if (test_name inside {"all", "error_stop"}) test_error_stop();
    if (test_name inside {"all", "interrupts"}) test_interrupts();
    if (test_name inside {"all", "upstream_drops"}) test_upstream_drops();
    if (test_name inside {"all", "reset_burst"}) test_reset_burst();
    if (test_name inside {"all", "reset_quiesced"}) test_reset_quiesced();

    for (int unit = 0; unit < NumUnits; unit++) begin
      int unsigned stub_errors = 0;
      unique case (unit)
        0: stub_errors = g_stub[0].u_stub.errors;
        1: stub_errors = g_stub[1].u_stub.errors;
        2: stub_errors = g_stub[2].u_stub.errors;
        3: stub_errors = g_stub[3].u_stub.errors;
        4: stub_errors = g_stub[4].u_stub.errors;
        default: stub_errors = g_stub[5].u_stub.errors;
      endcase
      if (stub_errors != 0)
        fail($sformatf("unit stub %0d saw %0d misrouted accesses", unit, stub_errors));
    end

    if (fails == 0)
      $display("PASS %s seed %0d build %0d at cycle %0d", test_name, seed, CfgSel, cycle);
    else $display("FAIL %s seed %0d build %0d: %0d errors", test_name, seed, CfgSel, fails);
    $finish;
  end

  initial begin
    wait (cycle == WatchdogClocks);
    $fatal(1, "watchdog: test still running after %0d clocks", WatchdogClocks);
  end

  final begin
    if (fails != 0) $fatal(1, "%0d checks failed", fails);
  end

endmodule
