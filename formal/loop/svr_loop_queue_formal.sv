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
  localparam int unsigned InFlight = svr_loop_pkg::StWrite;  // clocks a channel stays busy after the issue of its dump
  localparam int unsigned Seeds = 8;  // reseeds that can wait
  localparam int unsigned MaxAhead = Channels - 1 + Seeds;  // other dumps and waiting reseeds
  localparam int unsigned Depth = 8;  // ring entries, enough for one dump of each channel
  localparam int unsigned SlackW = 8;
  localparam int unsigned SeedW = 5;
  localparam int unsigned DumpW = 3;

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
  logic                          issue_clear;  // checked in the pipeline harness
  logic                          empty;

  svr_loop_queue #(
      .Cfg  (Cfg),
      .Depth(Depth)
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
      .issue_clear_o  (issue_clear),
      .empty_o        (empty)
  );

  // ARRIVALS AND ISSUES
  // Reseeds are numbered in the generation field, which stays fixed while a
  // reseed waits, and their channels are kept by number. Dumps are numbered
  // by arrival.
  logic [ SeedW-1:0] seeds_q;
  logic [ SeedW-1:0] seeds_issued_q;
  logic [ DumpW-1:0] dumps_q;
  logic [ DumpW-1:0] dumps_issued_q;
  logic [SlackW-1:0] pending_q;  // arrived and not yet issued
  logic [       1:0] seed_chan_q[Seeds];  // channel of each reseed, by number
  logic              dump;
  logic              seed_take;
  logic              issue_dump;
  logic              issue_seed;
  logic [       1:0] issued_channel;
  logic [       1:0] seed_channel;  // channel of the oldest waiting reseed

  assign seed_take      = reseed_valid && reseed_ready;
  assign issue_dump     = issue && !issue_reseed;
  assign issue_seed     = issue && issue_reseed;
  assign issued_channel = issue_channel[1:0];
  assign seed_channel   = seed_chan_q[seeds_issued_q[2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_q        <= '0;
      seeds_issued_q <= '0;
      dumps_q        <= '0;
      dumps_issued_q <= '0;
      pending_q      <= '0;
    end else begin
      seeds_q        <= seeds_q + SeedW'(seed_take);
      seeds_issued_q <= seeds_issued_q + SeedW'(issue_seed);
      dumps_q        <= dumps_q + DumpW'(dump);
      dumps_issued_q <= dumps_issued_q + DumpW'(issue_dump);
      pending_q      <= pending_q + SlackW'(dump) + SlackW'(seed_take) - SlackW'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (seed_take) seed_chan_q[seeds_q[2:0]] <= reseed.channel[1:0];
  end

  // RESEEDS OF EACH CHANNEL
  // chan_seeds_q counts the waiting reseeds of a channel. A dump notes those
  // that arrived before it in ahead_q, and may leave only when they are gone.
  logic [3:0] chan_seeds_q[Channels];
  logic [3:0] ahead_q     [Channels];

  // DUMPS
  // A channel dumps only with its previous dump issued and its code period
  // since its last dump.
  logic [Channels-1:0] held_q;
  logic [   DumpW-1:0] held_no_q    [Channels];
  logic [   SeedW-1:0] held_seeds_q [Channels];
  logic [  SlackW-1:0] slack_q      [Channels];
  logic [  SlackW-1:0] since_dump_q [Channels];
  logic [Channels-1:0] dumped_q;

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
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        since_dump_q[channel] <= '0;
        chan_seeds_q[channel] <= '0;
        ahead_q[channel]      <= '0;
      end
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        logic seed_in_channel;
        logic seed_out_channel;
        seed_in_channel  = seed_take && reseed.channel[1:0] == 2'(channel);
        seed_out_channel = issue_seed && seed_channel == 2'(channel);
        if (since_dump_q[channel] != '1) since_dump_q[channel] <= since_dump_q[channel] + 1'b1;
        if (slack_q[channel] != '0) slack_q[channel] <= slack_q[channel] - 1'b1;
        chan_seeds_q[channel] <= chan_seeds_q[channel] + 4'(seed_in_channel) - 4'(seed_out_channel);
        if (dump && event_slot == 2'(channel)) begin
          ahead_q[channel] <= chan_seeds_q[channel] - 4'(seed_out_channel);
        end else if (seed_out_channel && ahead_q[channel] != '0) begin
          ahead_q[channel] <= ahead_q[channel] - 1'b1;
        end
      end
      if (issue_dump && issued_channel < 2'(Channels)) held_q[issued_channel] <= 1'b0;
      if (dump) begin
        held_q[event_slot]        <= 1'b1;
        dumped_q[event_slot]      <= 1'b1;
        since_dump_q[event_slot]  <= '0;
        held_no_q[event_slot]     <= dumps_q;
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

  // RESEED SOURCE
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
  // The ring and the FIFO as the arrivals imply them, entry by entry, and
  // the unit's counts as the harness keeps them.
  localparam int unsigned IndexW = $clog2(Depth);

  logic [IndexW-1:0] head;
  logic [IndexW:0]   level;
  logic [2:0]        wait_count;
  logic [3:0]        fifo_level;
  logic [2:0]        fifo_read;

  logic             entry_mask[Depth];
  logic [1:0]       entry_slot[Depth];
  svr_reseed_t      payload   [Seeds];

  for (genvar index = 0; index < Depth; index++) begin : g_entry
    assign entry_mask[index] = u_queue.mask_q[index][0];
    assign entry_slot[index] = u_queue.slot_q[index];
  end

  for (genvar place = 0; place < Seeds; place++) begin : g_payload
    assign payload[place] = u_queue.u_payload.storage[place];
  end

  assign head       = u_queue.head_q;
  assign level      = u_queue.level_q;
  assign wait_count = u_queue.wait_q;
  assign fifo_level = u_queue.u_payload.level_q;
  assign fifo_read  = u_queue.u_payload.read_slot_q;

  // Reseeds still waiting that arrived before the dump of a channel. Only
  // these can be issued ahead of it.
  function automatic logic [SeedW-1:0] seeds_before(int unsigned channel);
    return held_seeds_q[channel] - seeds_issued_q;
  endfunction

  logic [Depth-1:0]    h_entry;
  logic                h_level;
  logic                h_payload;
  logic [Channels-1:0] h_counts;
  logic [Channels-1:0] h_busy;

  always_comb begin
    logic [IndexW:0] dumps_of[Channels];
    for (int unsigned channel = 0; channel < Channels; channel++) dumps_of[channel] = '0;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      logic [IndexW-1:0] index;
      logic [1:0]        slot;
      index = head + IndexW'(offset);
      slot  = entry_slot[index];
      h_entry[offset] = 1'b1;
      if (offset < 32'(level)) begin
        h_entry[offset] = entry_mask[index] && slot < 2'(Channels) && held_q[slot] &&
                          held_no_q[slot] == dumps_issued_q + DumpW'(offset) &&
                          32'(slack_q[slot]) >= Interval * (offset + 32'(seeds_before(slot))) +
                                                32'(wait_count) + 1 +
                                                ((offset == 0 && wait_count == '0) ?
                                                 32'(!u_queue.read_valid_q) +
                                                 32'(!u_queue.head_ready_q) : 0);
        if (offset + 1 < 32'(level)) begin
          h_entry[offset] = h_entry[offset] && entry_slot[index+1'b1] < 2'(Channels) &&
                            seeds_before(slot) <= seeds_before(entry_slot[index+1'b1]);
        end
        dumps_of[slot] = dumps_of[slot] + 1'b1;
      end
    end
    h_level = 32'(level) + 32'(SeedW'(seeds_q - seeds_issued_q)) == 32'(pending_q) &&
              DumpW'(dumps_q - dumps_issued_q) == DumpW'(level) &&
              u_queue.tail_q == head + IndexW'(level) && 32'(level) <= Channels;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      h_level = h_level && dumps_of[channel] == (IndexW + 1)'(held_q[channel]) &&
                (!held_q[channel] || dumped_q[channel]) &&
                (!held_q[channel] ||
                 32'(slack_q[channel]) + 32'(since_dump_q[channel]) <= Interval * (MaxAhead + 1));
    end
  end

  // Waiting reseeds sit in the FIFO in their order, and its two head stages
  // hold the current head whenever they are marked current.
  always_comb begin
    h_payload = 32'(fifo_level) == 32'(SeedW'(seeds_q - seeds_issued_q)) &&
                32'(fifo_level) <= Seeds &&
                u_queue.u_payload.write_slot_q == fifo_read + 3'(fifo_level) &&
                fifo_read == seeds_issued_q[2:0] &&
                (!seed_hold_q || seed_q.gen == GenW'(seeds_q) && seed_q.channel < ChannelW'(Channels)) &&
                (!u_queue.seed_ready_q || u_queue.seed_read_q) &&
                (!u_queue.seed_read_q ||
                 (fifo_level != '0 && u_queue.seed_channel_q == payload[fifo_read].channel &&
                  u_queue.seed_select_q == Channels'(1) << payload[fifo_read].channel));
    for (int unsigned place = 0; place < Seeds; place++) begin
      logic [2:0] slot;
      slot = fifo_read + 3'(place);
      if (place < 32'(fifo_level)) begin
        h_payload = h_payload && payload[slot].gen == GenW'(SeedW'(seeds_issued_q + SeedW'(place))) &&
                    payload[slot].channel == ChannelW'(seed_chan_q[slot]) &&
                    seed_chan_q[slot] < 2'(Channels);
      end
    end
  end

  // The unit's per-channel counts equal the harness's, and a dump's count
  // covers only reseeds that arrived before it. The FIFO head stage is
  // ready by the end of the issue wait whenever a dump waits for it.
  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      logic [3:0] waiting;
      logic [3:0] earlier;
      waiting = '0;
      earlier = '0;
      for (int unsigned place = 0; place < Seeds; place++) begin
        logic [2:0] slot;
        slot = fifo_read + 3'(place);
        if (place < 32'(fifo_level) && seed_chan_q[slot] == 2'(channel)) begin
          waiting = waiting + 1'b1;
          if (place < 32'(seeds_before(channel))) earlier = earlier + 1'b1;
        end
      end
      h_counts[channel] = u_queue.seeds_q[channel] == waiting && chan_seeds_q[channel] == waiting &&
                          u_queue.ahead_q[channel] == ahead_q[channel] &&
                          (!held_q[channel] ? ahead_q[channel] == '0 :
                           ahead_q[channel] == earlier &&
                           32'(seeds_before(channel)) <= 32'(fifo_level));
    end
  end

  // The FIFO head stages are ready no later than the issue wait or the ring's
  // head stages when the head dump waits for a reseed.
  logic h_seed_stage;

  always_comb begin
    int unsigned seed_lag;
    int unsigned head_lag;
    seed_lag = 32'(!u_queue.seed_read_q) + 32'(!u_queue.seed_ready_q);
    head_lag = 32'(!u_queue.read_valid_q) + 32'(!u_queue.head_ready_q);
    h_seed_stage = level == '0 || entry_slot[head] >= 2'(Channels) ||
                   ahead_q[entry_slot[head]] == '0 ||
                   seed_lag <= 32'(wait_count) || seed_lag <= head_lag;
  end

  logic h_head;

  always_comb begin
    logic [IndexW-1:0] index;
    index  = head;
    h_head = (!u_queue.head_ready_q || u_queue.read_valid_q) &&
             (!u_queue.read_valid_q ||
              (level != '0 && u_queue.read_mask_q[0] == entry_mask[index] &&
               u_queue.read_slot_q == entry_slot[index])) &&
             (!u_queue.head_ready_q ||
              (u_queue.head_rest_q == '0 &&
               u_queue.head_channel_q == u_queue.head_channel &&
               u_queue.head_select_q == Channels'(1) << u_queue.head_channel));
  end

  // The issue wait counts down from the last issue.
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
  // A dump leaves as the oldest dump, after the reseeds of its channel that
  // arrived before it. A reseed leaves as the oldest reseed, never ahead of a
  // dump of its channel that arrived before it.
  logic                p_order;
  logic                p_spacing;
  logic                p_not_busy;
  logic [Channels-1:0] p_in_time;
  logic                p_room;

  always_comb begin
    p_order = !issue ||
              (issue_reseed ? seeds_issued_q != seeds_q && issue_data.gen == GenW'(seeds_issued_q) &&
                              issued_channel == seed_channel &&
                              (!held_q[seed_channel] || ahead_q[seed_channel] != '0) :
                              issued_channel < 2'(Channels) && held_q[issued_channel] &&
                              held_no_q[issued_channel] == dumps_issued_q &&
                              ahead_q[issued_channel] == '0);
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
      h_totals : assert (h_level);
      h_reseeds : assert (h_payload);
      h_channel_counts : assert (&h_counts);
      h_seed_ready : assert (h_seed_stage);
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
  h_totals : assert property (@(posedge clk) disable iff (!rst_n) h_level);
  h_reseeds : assert property (@(posedge clk) disable iff (!rst_n) h_payload);
  h_channel_counts : assert property (@(posedge clk) disable iff (!rst_n) &h_counts);
  h_seed_ready : assert property (@(posedge clk) disable iff (!rst_n) h_seed_stage);
  h_busy_ahead : assert property (@(posedge clk) disable iff (!rst_n) &h_busy);
  h_issue_wait : assert property (@(posedge clk) disable iff (!rst_n) h_wait);
  h_head_regs : assert property (@(posedge clk) disable iff (!rst_n) h_head);
`endif

endmodule
