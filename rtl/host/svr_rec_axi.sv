// AXI4 write master that turns each queued record into one INCR burst.
module svr_rec_axi #(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter int unsigned Slots = 128,
    parameter int unsigned Outstanding = 8,
    parameter int unsigned DumpBeats = svr_pkg::DumpRecBeats,
    parameter int unsigned MeasBeats = svr_pkg::MeasRecBeats,
    parameter int unsigned AcqBeats = svr_pkg::AcqRecBeats,
    parameter int unsigned IndexW = 32,
    localparam int unsigned NumRings = svr_pkg::NumRings,
    localparam int unsigned SizeW = 5,
    localparam int unsigned LostFieldW = 16,
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned RingIdxW = $clog2(NumRings),
    localparam int unsigned MaxBeats = (DumpBeats > MeasBeats) ?
        ((DumpBeats > AcqBeats) ? DumpBeats : AcqBeats) :
        ((MeasBeats > AcqBeats) ? MeasBeats : AcqBeats),
    localparam int unsigned BeatIdxW = (MaxBeats > 1) ? $clog2(MaxBeats) : 1,
    localparam int unsigned BufAddrW = SlotIdxW + BeatIdxW,
    localparam int unsigned BeatW = svr_pkg::RecBeatW,
    localparam int unsigned AddrW = Cfg.AxiAddrW,
    localparam int unsigned DataW = Cfg.AxiDataW,
    localparam int unsigned IdW = Cfg.AxiIdW
) (
    input logic clk,
    input logic rst_n,
    input logic active_i,

    // RING QUEUES
    input logic                  head_valid_i [NumRings],
    input logic [  SlotIdxW-1:0] head_slot_i  [NumRings],
    input logic                  flush_i      [NumRings],
    input logic [    IndexW-1:0] issue_index_i[NumRings],
    input logic [LostFieldW-1:0] lost_i       [NumRings],
    input logic [     AddrW-1:0] base_i       [NumRings],
    input logic [     SizeW-1:0] size_i       [NumRings],

    output logic                pop_valid_o,
    output logic [RingIdxW-1:0] pop_ring_o,
    output logic                pop_flush_o,

    output logic                retire_valid_o,
    output logic [RingIdxW-1:0] retire_ring_o,
    output logic [SlotIdxW-1:0] retire_slot_o,
    output logic                retire_okay_o,

    // RECORD BUFFER READ PORT
    output logic                buf_re_o,
    output logic [BufAddrW-1:0] buf_raddr_o,
    input  logic [   BeatW-1:0] buf_rdata_i,

    // AXI4 WRITE MASTER
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [    IdW-1:0] m_axi_awid,
    output logic [  AddrW-1:0] m_axi_awaddr,
    output logic [        7:0] m_axi_awlen,
    output logic [        2:0] m_axi_awsize,
    output logic [        1:0] m_axi_awburst,
    output logic [        3:0] m_axi_awcache,
    output logic [        2:0] m_axi_awprot,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    output logic [  DataW-1:0] m_axi_wdata,
    output logic [DataW/8-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    input  logic [    IdW-1:0] m_axi_bid,
    input  logic [        1:0] m_axi_bresp
);

  localparam int unsigned EntryIdxW = (Outstanding > 1) ? $clog2(Outstanding) : 1;
  localparam int unsigned TableCountW = $clog2(Outstanding + 1);
  localparam int unsigned WordDepth = 3;  // enough to hide the read latency
  localparam int unsigned WordIdxW = $clog2(WordDepth);
  localparam int unsigned WordCountW = $clog2(WordDepth + 1);
  localparam int unsigned LenW = 8;
  localparam int unsigned RingBeats[NumRings] = '{DumpBeats, MeasBeats, AcqBeats};
  localparam logic [BeatIdxW-1:0] RingLastWord[NumRings] = '{
      BeatIdxW'(DumpBeats - 1),
      BeatIdxW'(MeasBeats - 1),
      BeatIdxW'(AcqBeats - 1)
  };
  localparam logic [7:0] RingLen[NumRings] = '{
      8'(2 * DumpBeats - 1),
      8'(2 * MeasBeats - 1),
      8'(2 * AcqBeats - 1)
  };
  localparam int unsigned LostLsb = 32;  // word 1 of the record
  localparam logic [2:0] SizeEightBytes = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiableBufferable = 4'b0011;

  typedef logic [SlotIdxW-1:0] slot_t;
  typedef logic [RingIdxW-1:0] ring_t;
  typedef logic [EntryIdxW-1:0] entry_t;

  function automatic int unsigned rec_log2(int unsigned beats);
    return $clog2(beats) + 4;
  endfunction

  // issue
  ring_t                    last_ring_q;
  logic   [   NumRings-1:0] request;
  logic   [   NumRings-1:0] grant;
  logic                     pop_valid;
  ring_t                    pop_ring;
  logic                     can_issue_q;  // AW register free and a table entry left
  logic                     aw_valid_next;
  logic   [TableCountW-1:0] table_count_next;
  logic                     allocate;
  logic   [      AddrW-1:0] ring_addr                                               [   NumRings];

  // address channel
  logic                     aw_valid_q;
  logic   [      AddrW-1:0] aw_addr_q;
  logic   [       LenW-1:0] aw_len_q;

  // burst table, in issue order
  ring_t                    entry_ring_q                                            [Outstanding];
  slot_t                    entry_slot_q                                            [Outstanding];
  logic   [ LostFieldW-1:0] entry_lost_q                                            [Outstanding];
  entry_t                   alloc_ptr_q;
  entry_t                   read_ptr_q;
  entry_t                   resp_ptr_q;
  logic   [TableCountW-1:0] table_count_q;
  logic   [TableCountW-1:0] unread_count_q;

  // buffer reads
  logic   [   BeatIdxW-1:0] read_word_q;
  logic                     read_last;
  logic                     read_go;
  logic                     fetch_valid_q;
  logic                     fetch_first_q;
  logic                     fetch_last_q;
  logic   [ LostFieldW-1:0] fetch_lost_q;
  logic   [      BeatW-1:0] fetch_word;

  // data words waiting for the W channel
  logic   [      BeatW-1:0] word_data_q                                             [  WordDepth];
  logic                     word_last_q                                             [  WordDepth];
  logic   [   WordIdxW-1:0] word_head_q;
  logic   [   WordIdxW-1:0] word_tail_q;
  logic   [ WordCountW-1:0] word_count_q;
  logic                     upper_half_q;
  logic                     w_fire;
  logic                     word_pop;

  logic                     b_fire;

  // RING SELECT
  // Round robin over the rings. A ring whose head is doomed by an error is
  // flushed without a burst, so it does not wait for the table.
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_request
    assign request[ring] = head_valid_i[ring] && (flush_i[ring] || can_issue_q);
  end

  // The rank of every ring after every possible last ring is a constant,
  // so the grant is a flat AND-OR of the requests.
  function automatic int unsigned rank(int unsigned last, int unsigned ring);
    return (ring + NumRings - last - 1) % NumRings;
  endfunction

  always_comb begin
    grant = '0;
    for (int unsigned last = 0; last < NumRings; last++) begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        logic beaten;
        beaten = 1'b0;
        for (int unsigned other = 0; other < NumRings; other++) begin
          if (rank(last, other) < rank(last, ring)) begin
            beaten = beaten || request[other];
          end
        end
        if (last_ring_q == ring_t'(last) && request[ring] && !beaten) begin
          grant[ring] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    pop_ring = '0;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      pop_ring = pop_ring | (grant[ring] ? ring_t'(ring) : '0);
    end
  end

  assign pop_valid = |request;
  assign allocate    = pop_valid && !flush_i[pop_ring];
  assign pop_valid_o = pop_valid;
  assign pop_ring_o  = pop_ring;
  assign pop_flush_o = flush_i[pop_ring];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ring_q <= '0;
    end else if (pop_valid) begin
      last_ring_q <= pop_ring;
    end
  end

  // BURST ADDRESS
  // Record k sits at BASE + (k mod entries) x REC_SIZE. The ring size is a
  // power of two and BASE is aligned to it, so the index is shifted, cut to
  // the ring size and merged under the upper bits of BASE.
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_address
    logic [AddrW-1:0] size_mask;
    logic [AddrW-1:0] offset;

    assign size_mask = (AddrW'(1) << size_i[ring]) - AddrW'(1);
    assign offset = AddrW'(issue_index_i[ring]) << rec_log2(RingBeats[ring]);
    assign ring_addr[ring] = (base_i[ring] & ~size_mask) | (offset & size_mask);
  end

  // ADDRESS CHANNEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (allocate) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= ring_addr[pop_ring];
      aw_len_q   <= RingLen[pop_ring];
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = aw_len_q;
  assign m_axi_awsize  = SizeEightBytes;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = CacheModifiableBufferable;
  assign m_axi_awprot  = '0;

  // ISSUE CREDIT
  // Registered from the next state, so the ring select starts from a flop.
  assign aw_valid_next    = allocate || (aw_valid_q && !m_axi_awready);
  assign table_count_next = table_count_q + TableCountW'(allocate) - TableCountW'(b_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      can_issue_q <= 1'b1;
    end else begin
      can_issue_q <= !aw_valid_next && table_count_next < TableCountW'(Outstanding);
    end
  end

  // BURST TABLE
  // The lost count goes into the record when its burst is issued.
  always_ff @(posedge clk) begin
    if (allocate) begin
      entry_ring_q[alloc_ptr_q] <= pop_ring;
      entry_slot_q[alloc_ptr_q] <= head_slot_i[pop_ring];
      entry_lost_q[alloc_ptr_q] <= lost_i[pop_ring];
    end
  end

  assign read_last = read_word_q == RingLastWord[entry_ring_q[read_ptr_q]];
  assign read_go   = unread_count_q != '0 && 32'(word_count_q) + 32'(fetch_valid_q) < WordDepth;
  assign b_fire    = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q    <= '0;
      read_ptr_q     <= '0;
      resp_ptr_q     <= '0;
      table_count_q  <= '0;
      unread_count_q <= '0;
      read_word_q    <= '0;
    end else begin
      table_count_q <= table_count_next;
      unread_count_q <= unread_count_q + TableCountW'(allocate) - TableCountW'(read_go && read_last);
      if (allocate) begin
        alloc_ptr_q <= alloc_ptr_q + EntryIdxW'(1);
      end
      if (b_fire) begin
        resp_ptr_q <= resp_ptr_q + EntryIdxW'(1);
      end
      if (read_go) begin
        if (read_last) begin
          read_word_q <= '0;
          read_ptr_q  <= read_ptr_q + EntryIdxW'(1);
        end else begin
          read_word_q <= read_word_q + BeatIdxW'(1);
        end
      end
    end
  end

  // BUFFER READ
  assign buf_re_o    = read_go;
  assign buf_raddr_o = {entry_slot_q[read_ptr_q], read_word_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_first_q <= 1'b0;
      fetch_last_q  <= 1'b0;
      fetch_lost_q  <= '0;
    end else begin
      fetch_valid_q <= read_go;
      fetch_first_q <= read_word_q == '0;
      fetch_last_q  <= read_last;
      fetch_lost_q  <= entry_lost_q[read_ptr_q];
    end
  end

  always_comb begin
    fetch_word = buf_rdata_i;
    if (fetch_first_q) begin
      fetch_word[LostLsb+:LostFieldW] = fetch_lost_q;
    end
  end

  // WORD QUEUE
  // Each 128-bit word leaves as two W beats, low half first.
  assign w_fire   = m_axi_wvalid && m_axi_wready;
  assign word_pop = w_fire && upper_half_q;

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      word_data_q[word_tail_q] <= fetch_word;
      word_last_q[word_tail_q] <= fetch_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_head_q  <= '0;
      word_tail_q  <= '0;
      word_count_q <= '0;
      upper_half_q <= 1'b0;
    end else begin
      word_count_q <= word_count_q + WordCountW'(fetch_valid_q) - WordCountW'(word_pop);
      if (fetch_valid_q) begin
        word_tail_q <= (32'(word_tail_q) == WordDepth - 1) ? '0 : word_tail_q + WordIdxW'(1);
      end
      if (word_pop) begin
        word_head_q <= (32'(word_head_q) == WordDepth - 1) ? '0 : word_head_q + WordIdxW'(1);
      end
      if (w_fire) begin
        upper_half_q <= !upper_half_q;
      end
    end
  end

  assign m_axi_wvalid = word_count_q != '0;
  assign m_axi_wdata  = upper_half_q ? word_data_q[word_head_q][BeatW-1:DataW] :
                                       word_data_q[word_head_q][DataW-1:0];
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = upper_half_q && word_last_q[word_head_q];

  // RESPONSES
  // Every burst carries ID 0, so responses return in issue order.
  assign m_axi_bready = active_i;
  assign retire_valid_o = b_fire;
  assign retire_ring_o = entry_ring_q[resp_ptr_q];
  assign retire_slot_o = entry_slot_q[resp_ptr_q];
  assign retire_okay_o = !m_axi_bresp[1];

  // EXOKAY never comes back for a normal write, and OKAY and EXOKAY differ
  // only in bit 0, so the response class is bit 1 alone.
  logic unused_bresp;
  assign unused_bresp = m_axi_bresp[0];

  // PARAMETER CHECKS
  if ((Outstanding & (Outstanding - 1)) != 0 || Outstanding < 2) begin : g_bad_outstanding
    $error("svr_rec_axi needs a power-of-two number of outstanding bursts");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  logic [TableCountW-1:0] written_q;  // bursts whose last beat went out, not yet answered
  logic [TableCountW-1:0] aw_done_q;  // bursts whose address went out, not yet answered
  logic                   aw_waiting_q;
  logic [      AddrW-1:0] aw_addr_seen_q;
  logic [       LenW-1:0] aw_len_seen_q;
  logic                   w_waiting_q;
  logic [      DataW-1:0] w_data_seen_q;
  logic                   w_last_seen_q;
  logic                   w_inside_q;  // the last beat taken did not end its burst

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= '0;
      aw_done_q      <= '0;
      aw_waiting_q   <= 1'b0;
      aw_addr_seen_q <= '0;
      aw_len_seen_q  <= '0;
      w_waiting_q    <= 1'b0;
      w_data_seen_q  <= '0;
      w_last_seen_q  <= 1'b0;
      w_inside_q     <= 1'b0;
    end else begin
      written_q <= written_q + TableCountW'(w_fire && m_axi_wlast) - TableCountW'(b_fire);
      aw_done_q <= aw_done_q + TableCountW'(m_axi_awvalid && m_axi_awready) - TableCountW'(b_fire);
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      aw_addr_seen_q <= m_axi_awaddr;
      aw_len_seen_q <= m_axi_awlen;
      w_waiting_q <= m_axi_wvalid && !m_axi_wready;
      w_data_seen_q <= m_axi_wdata;
      w_last_seen_q <= m_axi_wlast;
      w_inside_q <= w_fire && !m_axi_wlast;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !aw_waiting_q || (m_axi_awvalid && m_axi_awaddr == aw_addr_seen_q &&
      m_axi_awlen == aw_len_seen_q))
  else $error("AW dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
      !w_waiting_q || (m_axi_wvalid && m_axi_wdata == w_data_seen_q &&
      m_axi_wlast == w_last_seen_q))
  else $error("W dropped or changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_awvalid
      || 13'(m_axi_awaddr[11:0]) + 13'((32'(m_axi_awlen) + 1) * DataW / 8) <= 13'h1000)
  else $error("burst crosses a 4 KB boundary");

  assert property (@(posedge clk) disable iff (!rst_n) table_count_q <= TableCountW'(Outstanding))
  else $error("more bursts outstanding than allowed");

  assert property (@(posedge clk) disable iff (!rst_n) unread_count_q <= table_count_q)
  else $error("burst table read side ran ahead of the issue side");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(word_count_q) <= WordDepth)
  else $error("word queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid_q || 32'(word_count_q) < WordDepth || word_pop)
  else $error("word queue written while full");

  assert property (@(posedge clk) disable iff (!rst_n) !b_fire || (written_q != '0 && aw_done_q != '0))
  else $error("write response before the burst was complete");

  assert property (@(posedge clk) disable iff (!rst_n) !b_fire || m_axi_bid == '0)
  else $error("write response with an ID that was never issued");

  // A W burst that has started never drops wvalid before its last beat.
  assert property (@(posedge clk) disable iff (!rst_n) !w_inside_q || m_axi_wvalid)
  else $error("bubble inside a W burst");

  // INVARIANTS
  // The burst table pointers, the issue credit and the word pipeline agree
  // with the counts, so that an induction proof closes. Each is formed in
  // logic first, because the proof front end cannot read an array at a
  // variable index inside an assertion.
  logic  [TableCountW-1:0] lasts_in_pipe;  // bursts whose last word is read but not sent
  logic  [   WordIdxW-1:0] newest_word;
  logic                    newest_last;
  logic                    head_last;
  ring_t                   newest_ring;
  ring_t                   read_ring;
  logic                    aw_ok;
  logic                    read_ok;

  always_comb begin
    lasts_in_pipe = TableCountW'(fetch_valid_q && fetch_last_q);
    for (int unsigned position = 0; position < WordDepth; position++) begin
      logic [WordIdxW-1:0] index;
      index = WordIdxW'((32'(word_head_q) + position) % WordDepth);
      if (position < 32'(word_count_q) && word_last_q[index]) begin
        lasts_in_pipe = lasts_in_pipe + TableCountW'(1);
      end
    end
    newest_word = (word_tail_q == '0) ? WordIdxW'(WordDepth - 1) : word_tail_q - WordIdxW'(1);
    newest_last = fetch_valid_q ? fetch_last_q : (word_count_q == '0 || word_last_q[newest_word]);
    head_last = word_last_q[word_head_q];
    newest_ring = entry_ring_q[alloc_ptr_q-EntryIdxW'(1)];
    read_ring = entry_ring_q[read_ptr_q];
    aw_ok = !aw_valid_q || (aw_len_q == RingLen[newest_ring] &&
        (aw_addr_q & AddrW'(32'(aw_len_q) * DataW / 8 + DataW / 8 - 1)) == '0);
    read_ok = (newest_last == (read_word_q == '0)) &&
        (read_word_q == '0 || (unread_count_q != '0 && read_word_q <= RingLastWord[read_ring]));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ptr_q == resp_ptr_q + EntryIdxW'(table_count_q) &&
      read_ptr_q == alloc_ptr_q - EntryIdxW'(unread_count_q))
  else $error("burst table pointers disagree with the counts");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(last_ring_q) < NumRings)
  else $error("last ring served out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      can_issue_q == (!aw_valid_q && table_count_q < TableCountW'(Outstanding)))
  else $error("issue credit disagrees with the table");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(aw_done_q) + 32'(aw_valid_q) == 32'(table_count_q) &&
      32'(written_q) + 32'(unread_count_q) + 32'(lasts_in_pipe) == 32'(table_count_q))
  else $error("bursts sent disagree with the table");

  assert property (@(posedge clk) disable iff (!rst_n) aw_ok)
  else $error("burst address or length disagrees with its ring");

  assert property (@(posedge clk) disable iff (!rst_n) read_ok)
  else $error("buffer read position disagrees with the words in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      (word_count_q != '0 || !upper_half_q) &&
      !(upper_half_q && word_count_q == WordCountW'(1) && !fetch_valid_q && !head_last))
  else $error("next word of a burst not on its way");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(word_count_q) + 32'(fetch_valid_q) <= WordDepth && 32'(word_head_q) < WordDepth &&
      word_tail_q == WordIdxW'((32'(word_head_q) + 32'(word_count_q)) % WordDepth))
  else $error("word queue pointers disagree with its count");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
