// Each driver reads only its own fields of the shared burst struct.
/* verilator lint_off UNUSEDSIGNAL */
module svr_bus_tb;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  logic clk;
  logic rst_n = 1'b1;  // high until the first assignment, so that reset has a falling edge
  logic mem_rst_n = 1'b1;
  string fault;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "self-test still running after 3,000,000 clocks");
  end

  function automatic void check(bit ok, string text);
    if (ok) return;
    errors++;
    $error("%s", text);
  endfunction

  // REGISTER PORT
  logic        s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic        s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic        s_axil_rvalid, s_axil_rready;
  logic [19:0] s_axil_awaddr, s_axil_araddr;
  logic [2:0]  s_axil_awprot, s_axil_arprot;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0]  s_axil_wstrb;
  logic [1:0]  s_axil_bresp, s_axil_rresp;

  svr_bus_regfile regfile (.*);

  svr_axil_host host (
    .clk, .rst_n,
    .m_axil_awvalid(s_axil_awvalid), .m_axil_awready(s_axil_awready),
    .m_axil_awaddr(s_axil_awaddr), .m_axil_awprot(s_axil_awprot),
    .m_axil_wvalid(s_axil_wvalid), .m_axil_wready(s_axil_wready),
    .m_axil_wdata(s_axil_wdata), .m_axil_wstrb(s_axil_wstrb),
    .m_axil_bvalid(s_axil_bvalid), .m_axil_bready(s_axil_bready), .m_axil_bresp(s_axil_bresp),
    .m_axil_arvalid(s_axil_arvalid), .m_axil_arready(s_axil_arready),
    .m_axil_araddr(s_axil_araddr), .m_axil_arprot(s_axil_arprot),
    .m_axil_rvalid(s_axil_rvalid), .m_axil_rready(s_axil_rready),
    .m_axil_rdata(s_axil_rdata), .m_axil_rresp(s_axil_rresp)
  );

  // First clock edge, counted from reset release, at which awvalid is seen high
  int released_edges, first_aw_edge;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      released_edges <= 0;
      first_aw_edge <= -1;
    end else begin
      released_edges <= released_edges + 1;
      if (s_axil_awvalid && first_aw_edge < 0) first_aw_edge <= released_edges;
    end

  logic [31:0] model[16] = '{default: '0};  // the register file resets to zero

  task automatic lite_write(logic [19:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [1:0] resp;
    host.write32(addr, data, strb, resp);
    if (addr < 20'd64) begin
      for (int i = 0; i < 4; i++) if (strb[i]) model[addr[5:2]][8*i +: 8] = data[8*i +: 8];
      check(resp == Okay, $sformatf("write to %h answered %0d", addr, resp));
    end else
      check(resp == SlvErr, $sformatf("write to unmapped %h answered %0d", addr, resp));
  endtask

  task automatic lite_read(logic [19:0] addr);
    logic [31:0] data;
    logic [1:0] resp;
    host.read32(addr, data, resp);
    if (addr < 20'd64)
      check(resp == Okay && data == model[addr[5:2]],
            $sformatf("read of %h gave %h with %0d, expected %h", addr, data, resp, model[addr[5:2]]));
    else
      check(resp == SlvErr, $sformatf("read of unmapped %h answered %0d", addr, resp));
  endtask

  task automatic lite_test();
    logic [1:0] resp;
    for (int n = 0; n < 200; n++) begin
      logic [19:0] addr = 20'($urandom_range(23) * 4);
      host.order = n % 4;
      if ($urandom_range(1) == 1) lite_write(addr, $urandom, 4'($urandom));
      else lite_read(addr);
    end

    // writes and reads at the same time, on different registers
    fork
      for (int n = 0; n < 100; n++) lite_write(20'($urandom_range(7) * 4), $urandom, 4'($urandom));
      for (int n = 0; n < 100; n++) lite_read(20'($urandom_range(8, 23) * 4));
    join
    for (int i = 0; i < 16; i++) lite_read(20'(4 * i));

    // a write cut by reset, then a write in the first cycle after release
    regfile.stall_pct = 100;
    fork
      host.write32(20'h10, 32'h1234_5678, 4'hf, resp);
      begin
        repeat (20) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    check(resp == DecErr && host.aborted == 1, "write cut by reset was not reported as aborted");
    foreach (model[i]) model[i] = '0;
    regfile.stall_pct = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    host.wait_reset_release();
    host.order = 0;
    host.max_gap = 0;
    lite_write(20'h8, 32'hcafe_f00d, 4'hf);
    check(first_aw_edge == 1, $sformatf("first write after reset seen at edge %0d", first_aw_edge));
    lite_read(20'h8);
    host.order = 3;
    host.max_gap = 3;
    regfile.stall_pct = 30;
  endtask

  // RECORD MEMORY
  logic        s_axi_awvalid, s_axi_awready, s_axi_wvalid, s_axi_wready, s_axi_wlast;
  logic        s_axi_bvalid, s_axi_bready;
  logic [3:0]  s_axi_awid, s_axi_bid, s_axi_awcache;
  logic [31:0] s_axi_awaddr;
  logic [7:0]  s_axi_awlen, s_axi_wstrb;
  logic [2:0]  s_axi_awsize, s_axi_awprot;
  logic [1:0]  s_axi_awburst, s_axi_bresp;
  logic [63:0] s_axi_wdata;

  svr_axi_mem mem (.*);

  typedef struct packed {
    logic [3:0]    id;
    logic [31:0]   addr;
    logic [7:0]    len;
    logic [31:0]   tag;
    logic          is_record;
    logic [1023:0] record;
  } burst_t;

  typedef struct {
    int unsigned number;
    logic [1:0]  resp;
  } answer_t;

  mailbox #(burst_t) aw_box = new, w_box = new;
  answer_t b_expect[16][$];   // per ID, in AW order
  answer_t b_events[$];       // as answered
  logic [1:0] w_resp[$];      // in AW order, for the image
  logic [63:0] image[logic [28:0]];
  logic [1:0] fail_number[int unsigned];
  logic [31:0] fail_low, fail_high;
  logic [1:0] fail_resp;
  int unsigned aw_number, w_budget, gap, bready_stall;
  bit aw_busy, w_busy, in_reset;
  logic [1:0] last_b_resp;

  function automatic logic [63:0] beat(burst_t burst, int i);
    return burst.is_record ? burst.record[64*i +: 64] : {burst.tag, burst.addr + 32'(i) * 8};
  endfunction

  function automatic logic [1:0] planned(int unsigned number, logic [31:0] addr);
    if (fail_number.exists(number)) return fail_number[number];
    return addr >= fail_low && addr < fail_high ? fail_resp : Okay;
  endfunction

  function automatic void fail_next(int unsigned offset, logic [1:0] resp);
    fail_number[aw_number + offset] = resp;
    mem.fail_burst(aw_number + offset, resp);
  endfunction

  function automatic void fail_between(logic [31:0] low, logic [31:0] high, logic [1:0] resp);
    {fail_low, fail_high, fail_resp} = {low, high, resp};
    mem.clear_failures();
    foreach (fail_number[n]) mem.fail_burst(n, fail_number[n]);
    mem.fail_range(low, high, resp);
  endfunction

  task automatic send(burst_t burst);
    while (aw_box.num() >= 4 || w_box.num() >= 4 || in_reset) @(posedge clk);
    aw_box.put(burst);
    w_box.put(burst);
  endtask

  function automatic int unsigned owed();
    int unsigned total = 0;
    foreach (b_expect[i]) total += b_expect[i].size();
    return total;
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (aw_box.num() != 0 || w_box.num() != 0 || aw_busy || w_busy || owed() != 0);
  endtask

  // DRIVERS
  // The drivers change pins on the falling edge by blocking assignment and read the
  // handshakes of the rising edge from these flags.
  logic aw_fire, w_fire;

  always @(posedge clk or negedge mem_rst_n)
    if (!mem_rst_n) {aw_fire, w_fire} <= '0;
    else begin
      aw_fire <= s_axi_awvalid && s_axi_awready;
      w_fire  <= s_axi_wvalid && s_axi_wready;
    end

  initial begin
    burst_t burst;
    int wait_cycles, idle;
    {wait_cycles, idle} = '0;
    {s_axi_awvalid, s_axi_awid, s_axi_awaddr, s_axi_awlen} = '0;
    {s_axi_awsize, s_axi_awburst, s_axi_awcache, s_axi_awprot} = '0;
    forever begin
      @(negedge clk);
      if (!mem_rst_n) begin
        {s_axi_awvalid, aw_busy} = '0;
        continue;
      end

      if (aw_fire) begin
        answer_t answer;
        answer = '{aw_number, planned(aw_number, burst.addr)};
        b_expect[burst.id].push_back(answer);
        w_resp.push_back(answer.resp);
        aw_number++;
        {s_axi_awvalid, aw_busy} = '0;
        idle = $urandom_range(gap);
      end else if (s_axi_awvalid) begin
        if (fault == "aw_unstable" && ++wait_cycles == 2) s_axi_awaddr = burst.addr + 32'd8;
        continue;
      end

      if (idle > 0) idle--;
      else if (aw_box.try_get(burst) != 0) begin
        aw_busy = 1'b1;
        s_axi_awvalid = 1'b1;
        s_axi_awid    = burst.id;
        s_axi_awaddr  = burst.addr;
        s_axi_awlen   = burst.len;
        s_axi_awsize  = fault == "size" ? 3'd2 : 3'd3;
        s_axi_awburst = fault == "fixed" ? 2'b00 : 2'b01;
      end
    end
  end

  initial begin
    burst_t burst;
    int index, idle;
    {index, idle} = '0;
    {s_axi_wvalid, s_axi_wdata, s_axi_wstrb, s_axi_wlast} = '0;
    forever begin
      @(negedge clk);
      if (!mem_rst_n) begin
        {s_axi_wvalid, w_busy} = '0;
        continue;
      end

      if (w_fire) begin
        s_axi_wvalid = 1'b0;
        w_budget--;
        idle = $urandom_range(gap);
        if (++index > int'(burst.len)) begin
          if (w_resp.pop_front() == Okay)
            for (int i = 0; i <= int'(burst.len); i++) image[burst.addr[31:3] + 29'(i)] = beat(burst, i);
          w_busy = 1'b0;
        end
      end else if (s_axi_wvalid) continue;

      if (!w_busy && w_box.try_get(burst) != 0) {w_busy, index} = {1'b1, 32'd0};
      if (!w_busy || w_budget == 0) continue;
      if (idle > 0) begin
        idle--;
        continue;
      end
      s_axi_wvalid = 1'b1;
      s_axi_wdata  = beat(burst, index);
      s_axi_wstrb  = fault == "strb" && index == 1 ? 8'h7f : 8'hff;
      s_axi_wlast  = index == int'(burst.len) - (fault == "wlast" && burst.len > 2 ? 1 : 0);
    end
  end

  // RESPONSES
  function automatic void take_response();
    answer_t answer;
    if (b_expect[s_axi_bid].size() == 0) begin
      check(0, $sformatf("B for id %0d with nothing outstanding", s_axi_bid));
      return;
    end
    answer = b_expect[s_axi_bid].pop_front();
    check(s_axi_bresp == answer.resp,
          $sformatf("burst %0d answered %0d, planned %0d", answer.number, s_axi_bresp, answer.resp));
    b_events.push_back('{answer.number, s_axi_bresp});
    last_b_resp = s_axi_bresp;
  endfunction

  always @(posedge clk or negedge mem_rst_n) if (mem_rst_n && s_axi_bvalid && s_axi_bready) take_response();

  initial begin
    s_axi_bready = 1'b0;
    forever begin
      @(negedge clk);
      s_axi_bready = $urandom_range(99) >= bready_stall;
    end
  end

  task automatic reset_memory();
    burst_t burst;
    in_reset = 1'b1;
    @(negedge clk);
    mem_rst_n = 1'b0;
    while (aw_box.try_get(burst) != 0) ;
    while (w_box.try_get(burst) != 0) ;
    w_resp.delete();
    foreach (b_expect[i]) b_expect[i].delete();
    repeat (3) @(negedge clk);
    mem_rst_n = 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  task automatic random_traffic(int count, int longest);
    for (int n = 0; n < count; n++) begin
      burst_t burst = '0;
      int beats = $urandom_range(1, longest);
      burst.addr = 32'h1000_0000 + 32'($urandom_range(8191)) * 8;
      if (int'(burst.addr[11:0]) + beats * 8 > 4096) beats = (4096 - int'(burst.addr[11:0])) / 8;
      burst.id = 4'($urandom);
      burst.len = 8'(beats - 1);
      burst.tag = $urandom;
      if (fault == "cross4k" && n == 5) {burst.addr, burst.len} = {32'h1000_0ff0, 8'd3};
      send(burst);
    end
  endtask

  task automatic memory_test();
    fail_next(7, SlvErr);
    fail_next(40, DecErr);
    fail_between(32'h1000_2000, 32'h1000_2400, SlvErr);

    // short bursts and a slow B channel, so that answers pile up and overtake each other
    gap = 0;
    bready_stall = 90;
    random_traffic(100, 4);
    gap = 2;
    bready_stall = 30;
    for (int level = 0; level < 3; level++) begin
      mem.stall_pct = level * 45;
      mem.max_outstanding = $urandom_range(1, 8);
      random_traffic(100, 32);
    end

    // reset of the memory port in mid-traffic
    mem.stall_pct = 30;
    mem.max_outstanding = 8;
    mem.aw_waits_for_w = 1'b1;
    fork
      random_traffic(100, 32);
      begin
        repeat (400) @(posedge clk);
        reset_memory();
      end
    join
    wait_idle();
    mem.aw_waits_for_w = 1'b0;
  endtask

  // Stops a 16-beat burst after 6 beats and resets the port, which must drop it.
  task automatic half_burst_test();
    burst_t burst = '{id: 4'd5, addr: 32'h1000_8000, len: 8'd15, tag: 32'h0000_1111, default: '0};
    logic [63:0] old_words[16];
    int unsigned number;
    send(burst);
    wait_idle();
    foreach (old_words[i]) old_words[i] = mem.peek64(burst.addr + 32'(i) * 8);

    mem.stall_pct = 0;
    w_budget = 6;
    number = aw_number;
    burst.tag = 32'h0000_2222;
    send(burst);
    while (w_budget != 0) @(posedge clk);
    repeat (5) @(posedge clk);
    reset_memory();
    w_budget = '1;
    foreach (old_words[i])
      check(mem.peek64(burst.addr + 32'(i) * 8) == old_words[i], "half-written burst reached memory");
    foreach (mem.store.log[i])
      check(mem.store.log[i].number != number, "half-written burst was logged");

    burst.addr = 32'h1000_9000;
    send(burst);
    wait_idle();
    check(last_b_resp == Okay, "first burst after reset failed");
  endtask

  // RINGS
  task automatic ring_test();
    svr_ring_sb scoreboard;
    logic [31:0] base[3] = '{32'h8000_0000, 32'h8001_0000, 32'h8002_0000};
    int unsigned bytes[3] = '{2048, 1024, 512};
    int unsigned record[3] = '{128, 64, 64};
    logic [31:0] wr[3] = '{0, 0, 32'hffff_ffe0};  // the acquisition ring wraps its index
    logic [31:0] rd[3] = '{0, 0, 32'hffff_ffe0};
    logic [31:0] lost[3] = '{0, 0, 0};
    logic [15:0] sequence_number[3] = '{0, 0, 0};
    bit disabled[3] = '{0, 0, 0};
    bit planted = 1'b0;

    scoreboard = new(mem.store);
    mem.stall_pct = 40;
    foreach (base[r]) scoreboard.set_ring(r, base[r], bytes[r], record[r], wr[r]);
    fail_next(50, DecErr);

    for (int step = 0; step < 400; step++) begin
      int r = $urandom_range(2);
      int nbytes = r == 0 ? 128 : $urandom_range(1, 8) * 8;
      logic [31:0] entries = bytes[r] / record[r];
      bit [1023:0] data, expected;
      logic [1:0] resp;
      burst_t burst = '0;

      // firmware reads the ring, frees it and enables it again
      if ($urandom_range(3) == 0) begin
        scoreboard.check_published(r, wr[r], lost[r]);
        rd[r] = wr[r];
        disabled[r] = 1'b0;
      end

      // the next slot of the measurement ring fails for a while, so the ring stalls on it
      if (step == 100) begin
        logic [31:0] slot = base[1] + (wr[1] % (bytes[1] / record[1])) * record[1];
        fail_between(slot, slot + record[1], SlvErr);
      end
      if (step == 200) fail_between('0, '0, Okay);

      for (int w = 0; w < 32; w++) data[32*w +: 32] = $urandom;
      data[31:0] = {12'($urandom), 8'($urandom), 8'($urandom), 4'(r + 1)};
      data[63:32] = {sequence_number[r], lost[r][15:0]};
      sequence_number[r]++;
      expected = data;
      expected[47:32] = 16'($urandom);
      scoreboard.expect_record(r, expected, nbytes);

      if (disabled[r] || wr[r] - rd[r] == entries || $urandom_range(99) < 5) begin
        if (fault == "sb_uncounted" && !planted) planted = 1'b1;
        else lost[r]++;
        continue;
      end

      if (fault == "sb_content" && step > 30 && !planted) {planted, data[100]} = {1'b1, ~data[100]};
      burst.id = 4'(r);
      burst.addr = base[r] + (wr[r] % entries) * record[r];
      burst.len = 8'(record[r] / 8 - 1);
      burst.is_record = 1'b1;
      burst.record = data;
      send(burst);
      wait_idle();
      resp = last_b_resp;

      if (resp == Okay || (fault == "sb_failed" && !planted)) begin
        planted |= resp != Okay;
        wr[r]++;
        if (fault == "sb_dup" && step > 50 && !planted && wr[r] - rd[r] < entries) begin
          burst.addr = base[r] + (wr[r] % entries) * record[r];
          send(burst);
          wait_idle();
          {planted, wr[r]} = {1'b1, wr[r] + 1};
        end
      end else begin
        lost[r]++;
        disabled[r] = 1'b1;
      end
    end

    foreach (base[r]) scoreboard.check_published(r, wr[r], lost[r]);
    check(scoreboard.final_check() == 0, "ring scoreboard reported errors");
  endtask

  // FINAL MEMORY CHECK
  task automatic image_check();
    int unsigned bad = 0;
    foreach (image[k]) if (mem.peek64({k, 3'b000}) != image[k]) bad++;
    check(bad == 0 && mem.store.words.num() == image.num(),
          $sformatf("%0d of %0d words differ, memory holds %0d", bad, image.num(), mem.store.words.num()));
    check(mem.store.log.size() == b_events.size(),
          $sformatf("memory logged %0d bursts, %0d were answered", mem.store.log.size(), b_events.size()));
    foreach (b_events[i])
      if (i < mem.store.log.size())
        check(mem.store.log[i].number == b_events[i].number && mem.store.log[i].resp == b_events[i].resp,
              $sformatf("log entry %0d is burst %0d, answered burst %0d", i, mem.store.log[i].number,
                        b_events[i].number));
  endtask

  function automatic void summary();
    int unsigned failed = 0, overtaken = 0, newest = 0;
    foreach (b_events[i]) begin
      failed += 32'(b_events[i].resp != Okay);
      overtaken += 32'(b_events[i].number < newest);
      newest = b_events[i].number > newest ? b_events[i].number : newest;
    end
    $display("%0d bursts answered, %0d with an error, %0d overtaken, %0d aborted host transfers",
             b_events.size(), failed, overtaken, host.aborted);
  endfunction

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "";
    regfile.fault = fault;
    errors = 0;
    aw_number = 0;
    w_budget = '1;
    gap = 2;
    bready_stall = 30;
    {aw_busy, w_busy, in_reset} = '0;
    fail_between('0, '0, Okay);
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    host.wait_reset_release();

    lite_test();
    memory_test();
    half_burst_test();
    ring_test();
    image_check();

    summary();
    if (errors != 0) $fatal(1, "bus models self-test FAILED");
    $display("bus models self-test PASSED");
    $finish;
  end

endmodule
