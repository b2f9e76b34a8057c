// Record intake, record buffer and ring queues in front of the AXI4 write master.
module svr_rec_writer #(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter type rec_beat_t = svr_pkg::svr_rec_beat_t,
    parameter int unsigned Slots = 128,
    parameter int unsigned Outstanding = 8,
    parameter int unsigned DumpBeats = svr_pkg::DumpRecBeats,
    parameter int unsigned MeasBeats = svr_pkg::MeasRecBeats,
    parameter int unsigned AcqBeats = svr_pkg::AcqRecBeats,
    parameter int unsigned IndexW = 32,  // ring indices and lost counters
    localparam int unsigned NumRings = svr_pkg::NumRings,
    localparam int unsigned SizeW = 5,
    localparam int unsigned CountW = $clog2(Slots + 1),
    localparam int unsigned AddrW = Cfg.AxiAddrW,
    localparam int unsigned DataW = Cfg.AxiDataW,
    localparam int unsigned IdW = Cfg.AxiIdW,
    localparam int unsigned DropW = svr_pkg::RecDropW
) (
    input logic clk,
    input logic rst_n,
    input logic active_i,

    // RECORD STREAMS
    input  logic                  rec_valid_i[NumRings],
    output logic                  rec_ready_o[NumRings],
    input  rec_beat_t             rec_beat_i [NumRings],
    input  logic      [DropW-1:0] rec_drop_i [NumRings],  // records dropped upstream

    // RING CONTROL
    input logic              ring_ctrl_write_i [NumRings],
    input logic              ring_ctrl_enable_i[NumRings],
    input logic [ AddrW-1:0] ring_base_i       [NumRings],
    input logic [ SizeW-1:0] ring_size_i       [NumRings],
    input logic [IndexW-1:0] ring_rd_index_i   [NumRings],

    // RING STATE
    output logic              ring_enable_o     [NumRings],
    output logic              ring_error_o      [NumRings],
    output logic              ring_idle_o       [NumRings],
    output logic [IndexW-1:0] ring_wr_index_o   [NumRings],
    output logic [IndexW-1:0] ring_lost_o       [NumRings],
    output logic              ring_publish_o    [NumRings],
    output logic              ring_lost_event_o [NumRings],
    output logic              ring_error_event_o[NumRings],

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

  localparam int unsigned BeatW = svr_pkg::RecBeatW;
  localparam int unsigned MaxBeats = (DumpBeats > MeasBeats) ?
      ((DumpBeats > AcqBeats) ? DumpBeats : AcqBeats) :
      ((MeasBeats > AcqBeats) ? MeasBeats : AcqBeats);
  localparam int unsigned BeatIdxW = (MaxBeats > 1) ? $clog2(MaxBeats) : 1;
  localparam int unsigned SlotBeats = 1 << BeatIdxW;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned BufAddrW = SlotIdxW + BeatIdxW;
  localparam int unsigned BufDepth = Slots * SlotBeats;
  localparam int unsigned RingIdxW = $clog2(NumRings);
  localparam int unsigned RingBeats[NumRings] = '{DumpBeats, MeasBeats, AcqBeats};
  localparam logic [BeatIdxW-1:0] RingLastBeat[NumRings] = '{
      BeatIdxW'(DumpBeats - 1),
      BeatIdxW'(MeasBeats - 1),
      BeatIdxW'(AcqBeats - 1)
  };
  localparam int unsigned LostFieldW = 16;
  localparam int unsigned RingDump = 0;
  localparam int unsigned RingMeas = 1;
  localparam int unsigned RingAcq = 2;

  // record size in bytes is 16 per beat
  function automatic int unsigned rec_log2(int unsigned beats);
    return $clog2(beats) + 4;
  endfunction

  typedef logic [SlotIdxW-1:0] slot_t;
  typedef logic [RingIdxW-1:0] ring_t;

  typedef struct packed {
    logic  any;
    slot_t index;
  } found_t;

  // Lowest set bit by a binary tree, so the depth grows with log2(Slots).
  function automatic found_t find_first(logic [Slots-1:0] bits);
    logic  [Slots-1:0] any_level;
    slot_t             index_level[Slots];
    for (int slot = 0; slot < Slots; slot++) begin
      any_level[slot]   = bits[slot];
      index_level[slot] = slot_t'(slot);
    end
    for (int width = Slots >> 1; width >= 1; width = width >> 1) begin
      for (int node = 0; node < width; node++) begin
        index_level[node] = any_level[2*node] ? index_level[2*node] : index_level[2*node+1];
        any_level[node]   = any_level[2*node] || any_level[2*node+1];
      end
    end
    return '{any: any_level[0], index: index_level[0]};
  endfunction

  // ingest
  logic                    busy_q;
  ring_t                   stream_q;
  logic                    keep_q;
  slot_t                   slot_q;
  logic   [  BeatIdxW-1:0] beat_q;
  logic                    last_dump_q;  // the last record taken was a dump
  logic                    prefer_acq_q;  // measurement and search take turns
  logic   [  NumRings-1:0] pick;
  logic   [  NumRings-1:0] grant;
  ring_t                   stream;
  logic                    fire;
  logic                    first;
  logic                    keep;
  logic                    keep_now;
  slot_t                   slot_now;
  logic   [  BeatIdxW-1:0] beat_now;
  logic                    last_now;

  // upstream drops, registered on entry
  logic   [     DropW-1:0] upstream_drop_q                                    [NumRings];

  // free slots
  logic   [     Slots-1:0] free_q;
  logic   [     Slots-1:0] release_q;  // released in the previous cycle
  logic   [     Slots-1:0] release_next;
  logic   [     Slots-1:0] free_avail;
  logic   [     Slots-1:0] free_after;  // free_avail less the slot on offer
  slot_t                   next_free_q;
  logic                    any_free_q;
  found_t                  first_avail;
  found_t                  first_after;
  logic                    allocate;
  logic                    push;

  // ring queues
  slot_t                   link_q                                             [   Slots];
  slot_t                   head_q                                             [NumRings];
  slot_t                   tail_q                                             [NumRings];
  logic   [    CountW-1:0] queued_q                                           [NumRings];
  logic                    head_valid                                         [NumRings];

  // ring state
  logic                    ring_room                                          [NumRings];
  logic                    ring_flush                                         [NumRings];
  logic   [    IndexW-1:0] ring_issue_index                                   [NumRings];
  logic   [    CountW-1:0] ring_held                                          [NumRings];
  logic   [LostFieldW-1:0] ring_lost_field                                    [NumRings];

  // master side
  logic                    pop_valid;
  ring_t                   pop_ring;
  logic                    pop_flush;
  logic                    retire_valid;
  ring_t                   retire_ring;
  slot_t                   retire_slot;
  logic                    retire_okay;
  logic                    buf_re;
  logic   [  BufAddrW-1:0] buf_raddr;
  logic   [     BeatW-1:0] buf_rdata;

  // STREAM GRANT
  // The dump stream goes first at a record boundary unless the record just
  // taken was a dump and another stream is waiting, so the loop never waits
  // more than one other record and the other two cannot be starved.
  always_comb begin
    pick = '0;
    if (rec_valid_i[RingDump] && !(last_dump_q && (rec_valid_i[RingMeas] || rec_valid_i[RingAcq])))
    begin
      pick[RingDump] = 1'b1;
    end else if (rec_valid_i[RingMeas] && rec_valid_i[RingAcq] && prefer_acq_q) begin
      pick[RingAcq] = 1'b1;
    end else if (rec_valid_i[RingMeas]) begin
      pick[RingMeas] = 1'b1;
    end else if (rec_valid_i[RingAcq]) begin
      pick[RingAcq] = 1'b1;
    end else if (rec_valid_i[RingDump]) begin
      pick[RingDump] = 1'b1;
    end
  end

  always_comb begin
    grant = '0;
    if (busy_q) begin
      grant[stream_q] = 1'b1;
    end else if (active_i) begin
      grant = pick;
    end
  end

  always_comb begin
    stream = stream_q;
    if (!busy_q) begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (pick[ring]) begin
          stream = ring_t'(ring);
        end
      end
    end
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ready
    assign rec_ready_o[ring] = active_i && grant[ring];
  end

  // BEAT INTAKE
  // The drop decision is taken once, on the first beat, and the rest of a
  // dropped record is consumed without writing the buffer.
  assign fire     = |grant && rec_valid_i[stream] && active_i;
  assign first    = !busy_q;
  assign keep     = ring_enable_o[stream] && ring_room[stream] && any_free_q;
  assign keep_now = first ? keep : keep_q;
  assign slot_now = first ? next_free_q : slot_q;
  assign beat_now = first ? '0 : beat_q;
  assign last_now = beat_now == RingLastBeat[stream];
  assign allocate = fire && first && keep;
  assign push     = fire && last_now && keep_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      stream_q     <= '0;
      keep_q       <= 1'b0;
      slot_q       <= '0;
      beat_q       <= '0;
      last_dump_q  <= 1'b0;
      prefer_acq_q <= 1'b0;
    end else if (fire) begin
      busy_q   <= !last_now;
      stream_q <= stream;
      keep_q   <= keep_now;
      slot_q   <= slot_now;
      beat_q   <= beat_now + BeatIdxW'(1);
      if (first) begin
        last_dump_q <= stream == ring_t'(RingDump);
        if (stream == ring_t'(RingMeas)) begin
          prefer_acq_q <= 1'b1;
        end else if (stream == ring_t'(RingAcq)) begin
          prefer_acq_q <= 1'b0;
        end
      end
    end
  end

  // FREE SLOTS
  // A bitmap of free slots. The next free slot is found a cycle ahead, both
  // for the case that the slot on offer is taken and for the case that it is
  // not, so the intake only picks one of two registered answers. Released
  // slots rejoin the bitmap one cycle late to keep the write response out of
  // the search.
  always_comb begin
    release_next = '0;
    if (retire_valid) begin
      release_next[retire_slot] = 1'b1;
    end
    if (pop_valid && pop_flush) begin
      release_next[head_q[pop_ring]] = 1'b1;
    end
  end

  always_comb begin
    free_avail              = free_q | release_q;
    free_after              = free_avail;
    free_after[next_free_q] = 1'b0;
  end

  assign first_avail = find_first(free_avail);
  assign first_after = find_first(free_after);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q      <= '1;
      release_q   <= '0;
      next_free_q <= '0;
      any_free_q  <= 1'b1;
    end else begin
      release_q <= release_next;
      if (allocate) begin
        free_q      <= free_after;
        next_free_q <= first_after.index;
        any_free_q  <= first_after.any;
      end else begin
        free_q      <= free_avail;
        next_free_q <= first_avail.index;
        any_free_q  <= first_avail.any;
      end
    end
  end

  // RECORD BUFFER
  svr_ram_2p #(
      .Depth(BufDepth),
      .Width(BeatW)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (fire && keep_now),
      .waddr_i({slot_now, beat_now}),
      .wmask_i('1),
      .wdata_i(rec_beat_i[stream].data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // RING QUEUES
  // Completed records wait in a linked list per ring, in production order.
  always_ff @(posedge clk) begin
    if (push && queued_q[stream] != '0) begin
      link_q[tail_q[stream]] <= slot_now;
    end
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_queue
    logic push_here;
    logic pop_here;

    assign push_here        = push && stream == ring_t'(ring);
    assign pop_here         = pop_valid && pop_ring == ring_t'(ring);
    assign head_valid[ring] = queued_q[ring] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[ring]   <= '0;
        tail_q[ring]   <= '0;
        queued_q[ring] <= '0;
      end else begin
        queued_q[ring] <= queued_q[ring] + CountW'(push_here) - CountW'(pop_here);
        if (push_here) begin
          tail_q[ring] <= slot_now;
        end
        if (push_here && (queued_q[ring] == '0 || (pop_here && queued_q[ring] == CountW'(1)))) begin
          head_q[ring] <= slot_now;
        end else if (pop_here) begin
          head_q[ring] <= link_q[head_q[ring]];
        end
      end
    end
  end

  // RING STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        upstream_drop_q[ring] <= '0;
      end
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        upstream_drop_q[ring] <= rec_drop_i[ring];
      end
    end
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic mine;

    assign mine = stream == ring_t'(ring);
    assign ring_lost_field[ring] = LostFieldW'(ring_lost_o[ring]);

    svr_rec_ring #(
        .Slots  (Slots),
        .RecLog2(rec_log2(RingBeats[ring])),
        .IndexW (IndexW),
        .DropW  (DropW)
    ) u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .ctrl_write_i (ring_ctrl_write_i[ring]),
        .ctrl_enable_i(ring_ctrl_enable_i[ring]),
        .size_log2_i  (ring_size_i[ring]),
        .rd_index_i   (ring_rd_index_i[ring]),
        .accept_i     (allocate && mine),
        .drop_i       (fire && first && !keep && mine),
        .upstream_i   (upstream_drop_q[ring]),
        .issue_i      (pop_valid && !pop_flush && pop_ring == ring_t'(ring)),
        .flush_i      (pop_valid && pop_flush && pop_ring == ring_t'(ring)),
        .retire_i     (retire_valid && retire_ring == ring_t'(ring)),
        .retire_okay_i(retire_okay),
        .enable_o     (ring_enable_o[ring]),
        .error_stop_o (ring_error_o[ring]),
        .idle_o       (ring_idle_o[ring]),
        .room_o       (ring_room[ring]),
        .flush_o      (ring_flush[ring]),
        .wr_index_o   (ring_wr_index_o[ring]),
        .issue_index_o(ring_issue_index[ring]),
        .lost_o       (ring_lost_o[ring]),
        .held_o       (ring_held[ring]),
        .publish_o    (ring_publish_o[ring]),
        .lost_event_o (ring_lost_event_o[ring]),
        .error_event_o(ring_error_event_o[ring])
    );
  end

  // AXI4 MASTER
  svr_rec_axi #(
      .Cfg        (Cfg),
      .Slots      (Slots),
      .Outstanding(Outstanding),
      .DumpBeats  (DumpBeats),
      .MeasBeats  (MeasBeats),
      .AcqBeats   (AcqBeats),
      .IndexW     (IndexW)
  ) u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .active_i      (active_i),
      .head_valid_i  (head_valid),
      .head_slot_i   (head_q),
      .flush_i       (ring_flush),
      .issue_index_i (ring_issue_index),
      .lost_i        (ring_lost_field),
      .base_i        (ring_base_i),
      .size_i        (ring_size_i),
      .pop_valid_o   (pop_valid),
      .pop_ring_o    (pop_ring),
      .pop_flush_o   (pop_flush),
      .retire_valid_o(retire_valid),
      .retire_ring_o (retire_ring),
      .retire_slot_o (retire_slot),
      .retire_okay_o (retire_okay),
      .buf_re_o      (buf_re),
      .buf_raddr_o   (buf_raddr),
      .buf_rdata_i   (buf_rdata),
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
      .m_axi_bresp   (m_axi_bresp)
  );

  // PARAMETER CHECKS
  if (2 * DataW != BeatW) begin : g_bad_width
    $error("svr_rec_writer needs a record beat of two AXI data beats");
  end
  if ((Slots & (Slots - 1)) != 0 || Slots < 2) begin : g_bad_slots
    $error("svr_rec_writer needs a power-of-two slot count");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  localparam int unsigned SeqW = IndexW;

  logic  [  SeqW-1:0] accepted_q    [NumRings];
  logic  [  SeqW-1:0] published_q   [NumRings];
  logic  [  SeqW-1:0] lost_held_q   [NumRings];  // accepted records later counted lost
  logic  [  SeqW-1:0] dropped_q     [NumRings];
  logic  [  SeqW-1:0] next_pub_seq_q[NumRings];  // oldest live record of the ring
  logic  [  SeqW-1:0] slot_seq_q    [   Slots];
  ring_t              slot_ring_q   [   Slots];
  logic  [CountW-1:0] slots_of_ring [NumRings];
  logic  [  SeqW-1:0] retire_seq;
  logic               retire_lost   [NumRings];
  logic               flush_lost    [NumRings];

  ring_t              retire_owner;
  ring_t              flush_owner;
  slot_t              flush_slot;
  logic               retire_held;
  logic               flush_held;

  assign retire_seq   = slot_seq_q[retire_slot];
  assign retire_owner = slot_ring_q[retire_slot];
  assign retire_held  = !free_q[retire_slot] && !release_q[retire_slot];
  assign flush_slot   = head_q[pop_ring];
  assign flush_owner  = slot_ring_q[flush_slot];
  assign flush_held   = !free_q[flush_slot] && !release_q[flush_slot];

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      slots_of_ring[ring] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (!free_q[slot] && !release_q[slot] && slot_ring_q[slot] == ring_t'(ring)) begin
          slots_of_ring[ring] = slots_of_ring[ring] + CountW'(1);
        end
      end
      retire_lost[ring] = retire_valid && retire_ring == ring_t'(ring) && !ring_publish_o[ring];
      flush_lost[ring]  = pop_valid && pop_flush && pop_ring == ring_t'(ring);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        accepted_q[ring]     <= '0;
        published_q[ring]    <= '0;
        lost_held_q[ring]    <= '0;
        dropped_q[ring]      <= '0;
        next_pub_seq_q[ring] <= '0;
      end
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        accepted_q[ring] <= accepted_q[ring] + SeqW'(allocate && stream == ring_t'(ring));
        published_q[ring] <= published_q[ring] + SeqW'(ring_publish_o[ring]);
        lost_held_q[ring] <= lost_held_q[ring] + SeqW'(retire_lost[ring]) + SeqW'(flush_lost[ring]);
        dropped_q[ring] <= dropped_q[ring] + SeqW'(fire && first && !keep && stream == ring_t'(ring))
            + SeqW'(upstream_drop_q[ring]);
        // After an error every held record is doomed, so the next live one
        // is the next to be accepted.
        if (ring_publish_o[ring]) begin
          next_pub_seq_q[ring] <= retire_seq + SeqW'(1);
        end else if (ring_error_event_o[ring]) begin
          next_pub_seq_q[ring] <= accepted_q[ring] + SeqW'(allocate && stream == ring_t'(ring));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      slot_seq_q[next_free_q]  <= accepted_q[stream];
      slot_ring_q[next_free_q] <= stream;
    end
  end

  // Stream handshakes
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_stream_checks
    logic waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= rec_valid_i[ring] && !rec_ready_o[ring];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) !waiting_q || rec_valid_i[ring])
    else $error("record stream %0d dropped valid before ready", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(rec_valid_i[ring] && rec_ready_o[ring])
        || rec_beat_i[ring].last == (beat_now == RingLastBeat[ring]))
    else $error("record stream %0d marks its last beat out of place", ring);
  end

  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else $error("more than one record stream granted");

  // Slot ownership
  assert property (@(posedge clk) disable iff (!rst_n) !allocate || free_q[next_free_q])
  else $error("slot allocated twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      !retire_valid || (retire_held && retire_owner == retire_ring))
  else $error("write response for a slot that is not held by its ring");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop_valid && pop_flush) || (flush_held && flush_owner == pop_ring))
  else $error("flushed slot is not held by its ring");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(retire_valid && pop_valid && pop_flush) || retire_slot != flush_slot)
  else $error("one slot released twice in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || head_valid[pop_ring])
  else $error("pop from an empty ring queue");

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring_checks
    // Records of a ring are published in production order, none twice and
    // none skipped unless an error doomed it.
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_publish_o[ring] || retire_seq == next_pub_seq_q[ring])
    else $error("ring %0d published a record out of order, twice or after a gap", ring);

    // Every accepted record is held, published or counted lost
    assert property (@(posedge clk) disable iff (!rst_n)
        accepted_q[ring] == published_q[ring] + lost_held_q[ring] + SeqW'(ring_held[ring]))
    else $error("ring %0d lost track of an accepted record", ring);

    // LOST counts the dropped records and the lost accepted ones, until it saturates
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_lost_o[ring] == '1 || ring_lost_o[ring] == dropped_q[ring] + lost_held_q[ring])
    else $error("ring %0d lost counter disagrees with the records it lost", ring);

    assert property (@(posedge clk) disable iff (!rst_n) ring_held[ring] == slots_of_ring[ring])
    else $error("ring %0d count of held records disagrees with the slots it owns", ring);

    assert property (@(posedge clk) disable iff (!rst_n) ring_held[ring] >= queued_q[ring])
    else $error("ring %0d queue longer than its held records", ring);
  end

  // INVARIANTS
  // These restate where every held slot sits and which number it carries,
  // so that an induction proof closes. Simulation checks them as well. Each
  // is formed in logic first, because the proof front end cannot read an
  // array at a variable index inside an assertion.
  localparam int unsigned EntryIdxW = (Outstanding > 1) ? $clog2(Outstanding) : 1;

  logic [Slots-1:0] slot_queued_q;  // in a ring queue
  logic [Slots-1:0] slot_held;
  logic intake_held;
  logic table_valid[Outstanding];  // burst table, oldest first
  ring_t table_ring[Outstanding];
  slot_t table_slot[Outstanding];
  logic [SeqW-1:0] table_rank[Outstanding];  // older entries of the same ring
  logic [CountW-1:0] table_of_ring[NumRings];
  logic [SeqW-1:0] head_seq[NumRings];  // number of the queue head
  logic [CountW-1:0] doomed_issued[NumRings];
  logic [CountW-1:0] intake_count[NumRings];
  logic [CountW-1:0] queued_slots[NumRings];
  logic ends_ok[NumRings];

  logic [Outstanding-1:0] entry_ok;
  logic [Slots-1:0] place_ok;
  logic [Slots-1:0] window_ok;
  logic [Slots-1:0] link_ok;
  logic intake_ok;

  assign intake_held = busy_q && keep_q;
  assign slot_held   = ~free_q & ~release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_queued_q <= '0;
    end else begin
      if (pop_valid) begin
        slot_queued_q[head_q[pop_ring]] <= 1'b0;
      end
      if (push) begin
        slot_queued_q[slot_now] <= 1'b1;
      end
    end
  end

  // Burst table in age order
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      table_of_ring[ring] = '0;
    end
    for (int unsigned offset = 0; offset < Outstanding; offset++) begin
      logic [EntryIdxW-1:0] entry;
      entry               = u_axi.resp_ptr_q + EntryIdxW'(offset);
      table_valid[offset] = 32'(u_axi.table_count_q) > offset;
      table_ring[offset]  = u_axi.entry_ring_q[entry];
      table_slot[offset]  = u_axi.entry_slot_q[entry];
      table_rank[offset]  = SeqW'(table_of_ring[table_ring[offset]]);
      if (table_valid[offset]) begin
        table_of_ring[table_ring[offset]] = table_of_ring[table_ring[offset]] + CountW'(1);
      end
    end
  end

  // Ring queues
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      slot_t head;
      slot_t tail;
      head               = head_q[ring];
      tail               = tail_q[ring];
      intake_count[ring] = CountW'(intake_held && stream_q == ring_t'(ring));
      head_seq[ring]     = accepted_q[ring] - SeqW'(queued_q[ring]) - SeqW'(intake_count[ring]);
      queued_slots[ring] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        queued_slots[ring] = queued_slots[ring] +
            CountW'(slot_queued_q[slot] && slot_ring_q[slot] == ring_t'(ring));
      end
      ends_ok[ring] = queued_q[ring] == '0 ||
          (slot_queued_q[head] && slot_ring_q[head] == ring_t'(ring) &&
           slot_seq_q[head] == head_seq[ring] &&
           slot_queued_q[tail] && slot_ring_q[tail] == ring_t'(ring) &&
           slot_seq_q[tail] == head_seq[ring] + SeqW'(queued_q[ring]) - SeqW'(1));
    end
  end

  // Slots and table entries. The doomed bursts of a ring are its oldest, and
  // a flush can leave a gap in the numbers behind them, so only live bursts
  // are numbered from the queue head.
  always_comb begin
    for (int unsigned offset = 0; offset < Outstanding; offset++) begin
      ring_t ring;
      ring = table_ring[offset];
      entry_ok[offset] = !table_valid[offset] ||
          (32'(ring) < NumRings && slot_ring_q[table_slot[offset]] == ring &&
           (32'(table_rank[offset]) < 32'(doomed_issued[ring]) ||
            slot_seq_q[table_slot[offset]] ==
            head_seq[ring] - SeqW'(table_of_ring[ring]) + table_rank[offset]));
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic  [CountW-1:0] places;
      ring_t              ring;
      slot_t              next;
      ring = slot_ring_q[slot];
      next = link_q[slot];
      places = CountW'(free_q[slot]) + CountW'(release_q[slot]) + CountW'(slot_queued_q[slot]) +
               CountW'(intake_held && slot_q == slot_t'(slot));
      for (int unsigned offset = 0; offset < Outstanding; offset++) begin
        places = places + CountW'(table_valid[offset] && table_slot[offset] == slot_t'(slot));
      end
      place_ok[slot] = places == CountW'(1) && (!slot_held[slot] || 32'(ring) < NumRings);
      window_ok[slot] = !slot_queued_q[slot] ||
          SeqW'(slot_seq_q[slot] - head_seq[ring]) < SeqW'(queued_q[ring]);
      link_ok[slot] = !slot_queued_q[slot] || tail_q[ring] == slot_t'(slot) ||
          (slot_queued_q[next] && slot_ring_q[next] == ring &&
           slot_seq_q[next] == slot_seq_q[slot] + SeqW'(1));
    end
    intake_ok = !intake_held ||
        (slot_ring_q[slot_q] == stream_q && slot_seq_q[slot_q] == accepted_q[stream_q] - SeqW'(1));
  end

  assert property (@(posedge clk) disable iff (!rst_n) {any_free_q, next_free_q} == find_first(
      free_q
  ))
  else $error("next free slot disagrees with the free bitmap");

  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok)
  else $error("burst table entry of another ring or out of record order");

  assert property (@(posedge clk) disable iff (!rst_n) &place_ok)
  else $error("slot free, queued, in intake or in flight more than once or not at all");

  assert property (@(posedge clk) disable iff (!rst_n) &window_ok)
  else $error("queued slot outside its ring queue");

  assert property (@(posedge clk) disable iff (!rst_n) &link_ok)
  else $error("queued slot links to a record other than the next of its ring");

  assert property (@(posedge clk) disable iff (!rst_n) intake_ok)
  else $error("record in intake is not the newest of its ring");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stream_q) < NumRings && (!busy_q || (beat_q != '0 && beat_q <= RingLastBeat[stream_q])))
  else $error("intake beat count out of range");

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring_invariants
    logic [CountW-1:0] live;
    logic [CountW-1:0] issued;
    logic [CountW-1:0] doomed_queued;

    assign live                = g_ring[ring].u_ring.live_q;
    assign issued              = g_ring[ring].u_ring.issued_q;
    assign doomed_issued[ring] = g_ring[ring].u_ring.doomed_issued_q;
    assign doomed_queued       = g_ring[ring].u_ring.doomed_queued_q;

    assert property (@(posedge clk) disable iff (!rst_n)
        queued_slots[ring] == queued_q[ring] && ends_ok[ring])
    else $error("ring %0d queue count, head or tail disagrees with its slots", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ring_held[ring]) ==
        32'(table_of_ring[ring]) + 32'(queued_q[ring]) + 32'(intake_count[ring]))
    else $error("ring %0d held records are not in the table, the queue or the intake", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(issued) + 32'(doomed_issued[ring]) == 32'(table_of_ring[ring]))
    else $error("ring %0d bursts in flight disagree with the burst table", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(doomed_queued) + 32'(live) == 32'(issued) + 32'(queued_q[ring]) + 32'(intake_count[ring]))
    else $error("ring %0d records waiting disagree with its queue", ring);

    assert property (@(posedge clk) disable iff (!rst_n) doomed_queued == '0 || issued == '0)
    else $error("ring %0d has a live burst in flight beside doomed records", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        next_pub_seq_q[ring] == accepted_q[ring] - SeqW'(live))
    else $error("ring %0d next record to publish is not its oldest live one", ring);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
