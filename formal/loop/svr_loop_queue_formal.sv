// Formal harness of the loop's dump and reseed queue at one engine, against free arrivals.
module svr_loop_queue_formal
  import svr_pkg::*;
#(
    parameter int unsigned DumpSpacing = 256  // clocks between two dumps of one channel
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic        dump_in,
    input logic        seed_in,
    input svr_reseed_t seed_data_in
);

  localparam svr_cfg_t Cfg = SvrCfgSmall;
  localparam int unsigned Channels = SlotsPerSample * Cfg.Engines;
  localparam int unsigned Interval = 8;
  localparam int unsigned InFlight = 54;  // clocks a channel stays busy after the issue of its dump
  localparam int unsigned MaxAhead = Channels - 1 + 8;  // other dumps and waiting reseeds
  localparam int unsigned SlackW = 8;

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // TIMEBASE
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] event_slot;

  always_ff @(posedge clk) begin
    slot_q <= (slot_q == SlotW'(SlotsPerSample - 1)) ? '0 : slot_q + 1'b1;
  end

  assign event_slot = (slot_q == '0) ? 2'd1 : (slot_q == 2'd1) ? 2'd2 : 2'd0;

  // DUT
  svr_eng_event_t                engine_event[Cfg.Engines];
  logic                          reseed_valid;
  logic                          reseed_ready;
  svr_reseed_t                   reseed;
  logic          [Channels-1:0]  busy;
  logic                          issue;
  logic                          issue_reseed;
  logic          [ChannelW-1:0]  issue_channel;
  logic          [Channels-1:0]  issue_select;
  svr_reseed_t                   issue_data;
  logic                          empty;

  svr_loop_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_i        (engine_event),
      .reseed_valid_i (reseed_valid),
      .reseed_ready_o (reseed_ready),
      .reseed_i       (reseed),
      .busy_i         (busy),
      .issue_o        (issue),
      .issue_reseed_o (issue_reseed),
      .issue_channel_o(issue_channel),
      .issue_select_o (issue_select),
      .issue_data_o   (issue_data),
      .empty_o        (empty)
  );

  // ARRIVAL ORDER
  // Reseeds are numbered in the generation field, which stays fixed while a
  // reseed waits. A dump notes how many reseeds came before it, so it must
  // leave after exactly those.
  localparam int unsigned SeedW = 4;

  logic [SeedW-1:0] seeds_q;
  logic [SeedW-1:0] seeds_issued_q;
  logic [SlackW-1:0] pending_q;  // arrived and not yet issued
  logic             dump;
  logic             seed_take;

  assign seed_take = reseed_valid && reseed_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_q        <= '0;
      seeds_issued_q <= '0;
      pending_q      <= '0;
    end else begin
      seeds_q        <= seeds_q + SeedW'(seed_take);
      seeds_issued_q <= seeds_issued_q + SeedW'(issue && issue_reseed);
      pending_q      <= pending_q + SlackW'(dump) + SlackW'(seed_take) - SlackW'(issue);
    end
  end

  // DUMPS
  // A channel dumps only with its previous dump issued and its code period
  // since its last dump.
  logic [Channels-1:0] held_q;
  logic [  SeedW-1:0] held_seeds_q [Channels];
  logic [  SlackW-1:0] slack_q      [Channels];
  logic [  SlackW-1:0] since_dump_q [Channels];
  logic [Channels-1:0] dumped_q;
  logic                issue_dump;
  logic [1:0]          issued_channel;

  assign issue_dump     = issue && !issue_reseed;
  assign issued_channel = issue_channel[1:0];

  always_comb begin
    dump = dump_in && rst_n && !held_q[event_slot];
    if (dumped_q[event_slot] && 32'(since_dump_q[event_slot]) < DumpSpacing) dump = 1'b0;
  end

  always_comb begin
    engine_event[0]       = '0;
    engine_event[0].valid = rst_n;
    engine_event[0].slot  = event_slot;
    engine_event[0].dump  = dump;
    engine_event[0].epoch = dump;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      dumped_q <= '0;
      for (int unsigned channel = 0; channel < Channels; channel++) since_dump_q[channel] <= '0;
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if (since_dump_q[channel] != '1) since_dump_q[channel] <= since_dump_q[channel] + 1'b1;
        if (slack_q[channel] != '0) slack_q[channel] <= slack_q[channel] - 1'b1;
      end
      if (issue_dump && issued_channel < 2'(Channels)) held_q[issued_channel] <= 1'b0;
      if (dump) begin
        held_q[event_slot]        <= 1'b1;
        dumped_q[event_slot]      <= 1'b1;
        since_dump_q[event_slot]  <= '0;
        held_seeds_q[event_slot]  <= seeds_q;
        slack_q[event_slot]       <= SlackW'(Interval) + SlackW'(Interval) * pending_q;
      end
    end
  end

  // BUSY CHANNELS
  // As in the unit, a channel is busy from the clock after the issue of its
  // dump to its write-back.
  logic [5:0] busy_count_q[Channels];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned channel = 0; channel < Channels; channel++) busy_count_q[channel] <= '0;
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if (busy_count_q[channel] != '0) busy_count_q[channel] <= busy_count_q[channel] - 1'b1;
      end
      if (issue_dump && issued_channel < 2'(Channels)) busy_count_q[issued_channel] <= 6'(InFlight);
    end
  end

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      busy[channel] = busy_count_q[channel] != '0;
    end
  end

  // RESEEDS
  // A reseed is held until taken.
  logic        seed_hold_q;
  svr_reseed_t seed_q;
  svr_reseed_t seed_fresh;

  always_comb begin
    seed_fresh         = seed_data_in;
    seed_fresh.channel = ChannelW'(seed_data_in.channel[1:0] == 2'd3 ? 2'd0 : seed_data_in.channel[1:0]);
    seed_fresh.gen     = GenW'(seeds_q);
    reseed             = seed_hold_q ? seed_q : seed_fresh;
    reseed_valid       = seed_hold_q || (seed_in && rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_hold_q <= 1'b0;
    else seed_hold_q <= reseed_valid && !reseed_ready;
  end

  always_ff @(posedge clk) begin
    if (!seed_hold_q) seed_q <= seed_fresh;
  end

  // ISSUE SPACING
  logic [2:0] since_issue_q;
  logic       issued_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_issue_q <= '0;
      issued_once_q <= 1'b0;
    end else begin
      if (issue) begin
        since_issue_q <= '0;
        issued_once_q <= 1'b1;
      end else if (since_issue_q != '1) begin
        since_issue_q <= since_issue_q + 1'b1;
      end
    end
  end


  // INDUCTION HELPERS
  // The queue contents as the arrivals imply them, entry by entry.
  localparam int unsigned Depth = svr_loop_pkg::QueueDepth;
  localparam int unsigned IndexW = $clog2(Depth);

  logic [IndexW-1:0] head;
  logic [IndexW:0]   level;
  logic [2:0]        wait_count;

  logic             entry_kind[Depth];
  logic             entry_mask[Depth];
  logic [1:0]       entry_slot[Depth];
  svr_reseed_t      payload   [8];

  for (genvar index = 0; index < Depth; index++) begin : g_entry
    assign entry_kind[index] = u_queue.kind_q[index];
    assign entry_mask[index] = u_queue.mask_q[index][0];
    assign entry_slot[index] = u_queue.slot_q[index];
  end

  for (genvar place = 0; place < 8; place++) begin : g_payload
    assign payload[place] = u_queue.u_payload.storage[place];
  end

  assign head       = u_queue.head_q;
  assign level      = u_queue.level_q;
  assign wait_count = u_queue.wait_q;

  logic [Depth-1:0] h_entry;
  logic             h_level;
  logic             h_payload;
  logic [Channels-1:0] h_busy;

  always_comb begin
    logic [SeedW-1:0] seeds_ahead;
    logic [IndexW:0]  dumps_of[Channels];
    seeds_ahead = '0;
    for (int unsigned channel = 0; channel < Channels; channel++) dumps_of[channel] = '0;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      logic [IndexW-1:0] index;
      logic              kind;
      logic [1:0]        slot;
      index = head + IndexW'(offset);
      kind  = entry_kind[index];
      slot  = entry_slot[index];
      h_entry[offset] = 1'b1;
      if (offset < 32'(level)) begin
        if (kind) begin
          seeds_ahead = seeds_ahead + 1'b1;
        end else begin
          h_entry[offset] = entry_mask[index] && slot < 2'(Channels) && held_q[slot] &&
                            held_seeds_q[slot] == seeds_issued_q + seeds_ahead &&
                            32'(slack_q[slot]) >= Interval * offset + 32'(wait_count) + 1 +
                                                  ((offset == 0 && wait_count == '0) ?
                                                   32'(!u_queue.read_valid_q) +
                                                   32'(!u_queue.head_ready_q) : 0);
          dumps_of[slot] = dumps_of[slot] + 1'b1;
        end
      end
    end
    h_level = 32'(level) == 32'(pending_q) && seeds_ahead == SeedW'(seeds_q - seeds_issued_q) &&
              u_queue.tail_q == head + IndexW'(level) && 32'(level) <= MaxAhead + 1;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      h_level = h_level && dumps_of[channel] == (IndexW + 1)'(held_q[channel]) &&
                (!held_q[channel] ||
                 32'(slack_q[channel]) + 32'(since_dump_q[channel]) <= Interval * (MaxAhead + 1));
    end
  end

  // Waiting reseeds sit in the payload FIFO in their order.
  always_comb begin
    h_payload = 32'(u_queue.u_payload.level_q) == 32'(SeedW'(seeds_q - seeds_issued_q)) &&
                u_queue.u_payload.write_slot_q ==
                u_queue.u_payload.read_slot_q + 3'(u_queue.u_payload.level_q) &&
                (!seed_hold_q || seed_q.gen == GenW'(seeds_q) && seed_q.channel < ChannelW'(Channels));
    for (int unsigned place = 0; place < 8; place++) begin
      logic [2:0] slot;
      slot = u_queue.u_payload.read_slot_q + 3'(place);
      if (place < 32'(u_queue.u_payload.level_q)) begin
        h_payload = h_payload && payload[slot].gen == GenW'(SeedW'(seeds_issued_q + SeedW'(place)));
      end
    end
  end

  // The issue wait counts down from the last issue.
  // The two head registers hold the current head entry and its decode
  // whenever they are marked current.
  logic h_head;

  always_comb begin
    logic [IndexW-1:0] index;
    index  = head;
    h_head = (!u_queue.head_ready_q || u_queue.read_valid_q) &&
             (!u_queue.read_valid_q ||
              (level != '0 && u_queue.read_reseed_q == entry_kind[index] &&
               u_queue.read_mask_q[0] == entry_mask[index] &&
               u_queue.read_slot_q == entry_slot[index])) &&
             (!u_queue.head_ready_q ||
              (u_queue.head_reseed_q == u_queue.read_reseed_q &&
               u_queue.head_rest_q == '0 &&
               u_queue.head_channel_q == u_queue.head_channel &&
               u_queue.head_select_q == Channels'(1) << u_queue.head_channel));
  end

  logic h_wait;

  assign h_wait = issued_once_q ? 32'(wait_count) + 32'(since_issue_q) == Interval - 1 ||
                                  since_issue_q == 3'd7 && wait_count == '0 :
                                  wait_count == '0;

  // A channel is busy long before its next dump.
  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      h_busy[channel] = busy_count_q[channel] == '0 ||
                        (!held_q[channel] && dumped_q[channel] &&
                         32'(since_dump_q[channel]) + 32'(busy_count_q[channel]) <= 8 + 8 * MaxAhead + InFlight);
    end
  end

  // PROPERTIES
  logic                p_order;
  logic                p_spacing;
  logic                p_not_busy;
  logic [Channels-1:0] p_in_time;
  logic                p_room;

  always_comb begin
    p_order = !issue ||
              (issue_reseed ? seeds_issued_q != seeds_q && issue_data.gen == GenW'(seeds_issued_q) :
                              issued_channel < 2'(Channels) && held_q[issued_channel] &&
                              held_seeds_q[issued_channel] == seeds_issued_q);
    p_spacing  = !issue || !issued_once_q || 32'(since_issue_q) >= Interval - 1;
    p_not_busy = !issue_dump || issued_channel >= 2'(Channels) || !busy[issued_channel];
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      p_in_time[channel] = !held_q[channel] || slack_q[channel] != '0;
    end
    p_room = !dump || 32'(pending_q) <= MaxAhead;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_order : assert (p_order);
      a_spacing : assert (p_spacing);
      a_not_busy : assert (p_not_busy);
      a_in_time : assert (&p_in_time);
      a_room : assert (p_room);
`ifdef INDUCTION
      h_entries : assert (&h_entry);
      h_counts : assert (h_level);
      h_reseeds : assert (h_payload);
      h_busy_ahead : assert (&h_busy);
      h_issue_wait : assert (h_wait);
      h_head_regs : assert (h_head);
`endif
    end
  end
`else
  a_order : assert property (@(posedge clk) disable iff (!rst_n) p_order);
  a_spacing : assert property (@(posedge clk) disable iff (!rst_n) p_spacing);
  a_not_busy : assert property (@(posedge clk) disable iff (!rst_n) p_not_busy);
  a_in_time : assert property (@(posedge clk) disable iff (!rst_n) &p_in_time);
  a_room : assert property (@(posedge clk) disable iff (!rst_n) p_room);
  h_entries : assert property (@(posedge clk) disable iff (!rst_n) &h_entry);
  h_counts : assert property (@(posedge clk) disable iff (!rst_n) h_level);
  h_reseeds : assert property (@(posedge clk) disable iff (!rst_n) h_payload);
  h_busy_ahead : assert property (@(posedge clk) disable iff (!rst_n) &h_busy);
  h_issue_wait : assert property (@(posedge clk) disable iff (!rst_n) h_wait);
  h_head_regs : assert property (@(posedge clk) disable iff (!rst_n) h_head);
`endif

endmodule
