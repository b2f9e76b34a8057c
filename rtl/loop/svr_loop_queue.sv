// Dump and reseed queue, issuing one entry per service interval with dumps ahead of other channels' reseeds.
module svr_loop_queue
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type eng_event_t = svr_eng_event_t,
    parameter type reseed_t = svr_reseed_t,
    parameter int unsigned Depth = QueueDepth,  // dump ring entries
    localparam int unsigned Engines = Cfg.Engines,
    localparam int unsigned Channels = SlotsPerSample * Engines
) (
    input logic clk,
    input logic rst_n,

    // ARRIVALS
    input  eng_event_t event_i       [Engines],
    input  logic       reseed_valid_i,
    output logic       reseed_ready_o,
    input  reseed_t    reseed_i,

    // SERVICE
    input  logic    [Channels-1:0] busy_i,           // a dump of the channel is in flight
    output logic                   issue_o,
    output logic                   issue_reseed_o,
    output logic    [ChannelW-1:0] issue_channel_o,
    output logic    [Channels-1:0] issue_select_o,   // the same channel, one-hot
    output reseed_t                issue_data_o,
    output logic                   issue_clear_o,    // no reseed of the issued dump's channel waits
    output logic                   empty_o           // no dump waits
);

  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned WaitW = $clog2(Interval);
  localparam int unsigned PendW = $clog2(ReseedSlots + 1);
  localparam int unsigned ChanW = $clog2(Channels);
  localparam int unsigned EngineIdxW = (Engines > 1) ? $clog2(Engines) : 1;

  // DUMP RING
  // An entry holds every dump of one clock as a mask of engines, all of the
  // same slot. Reseeds wait apart in their own FIFO.
  logic [Engines-1:0] mask_q      [Depth];
  logic [  SlotW-1:0] slot_q      [Depth];
  logic [ IndexW-1:0] head_q;
  logic [ IndexW-1:0] tail_q;
  logic [ LevelW-1:0] level_q;

  // ARRIVAL DECODE
  logic [Engines-1:0] arrive_mask;
  logic [  SlotW-1:0] arrive_slot;
  logic               push_group;
  logic               push_reseed;

  always_comb begin
    arrive_mask = '0;
    arrive_slot = '0;
    for (int engine = Engines - 1; engine >= 0; engine--) begin
      arrive_mask[engine] = event_i[engine].dump;
      if (event_i[engine].dump) begin
        arrive_slot = event_i[engine].slot;
      end
    end
  end

  assign push_group  = |arrive_mask;
  assign push_reseed = reseed_valid_i && reseed_ready_o;

  // RESEED FIFO
  logic    payload_pop;
  logic    payload_valid;
  logic    payload_ready;
  logic [$clog2(ReseedSlots + 1)-1:0] payload_level;
  reseed_t payload_head;

  svr_fifo #(
      .data_t     (reseed_t),
      .Depth      (ReseedSlots),
      .FallThrough(1'b0)
  ) u_payload (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (push_reseed),
      .in_ready_o (payload_ready),
      .in_data_i  (reseed_i),
      .out_valid_o(payload_valid),
      .out_ready_i(payload_pop),
      .out_data_o (payload_head),
      .level_o    (payload_level)
  );

  // Ready looks at the level only, so it never depends on this clock's issue.
  assign reseed_ready_o = 32'(payload_level) < ReseedSlots;

  // DUMP HEAD
  // The head entry is read into registers and decoded in the next clock, so
  // the issue decision is a register compare and a few bits. The head only
  // changes at an issue or when the ring fills from empty, and either leaves
  // the two register stages stale for one clock each.
  logic                  head_valid;
  logic                  read_valid_q;  // the read stage holds the current head
  logic                  head_ready_q;  // the decoded stage holds the current head
  logic [   Engines-1:0] read_mask_q;
  logic [     SlotW-1:0] read_slot_q;
  logic [   Engines-1:0] head_first;
  logic [EngineIdxW-1:0] head_engine;
  logic [  ChannelW-1:0] head_channel;
  logic [  ChannelW-1:0] head_channel_q;
  logic [  Channels-1:0] head_select_q;  // the head's channel, one-hot
  logic [   Engines-1:0] head_rest_q;

  assign head_valid = level_q != '0;
  assign head_first = read_mask_q & (~read_mask_q + 1'b1);

  always_ff @(posedge clk) begin
    read_mask_q <= mask_q[head_q];
    read_slot_q <= slot_q[head_q];
  end

  always_comb begin
    head_engine = '0;
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      if (head_first[engine]) begin
        head_engine = EngineIdxW'(engine);
      end
    end
  end

  assign head_channel = ChannelW'(head_engine) * ChannelW'(SlotsPerSample) + ChannelW'(read_slot_q);

  always_ff @(posedge clk) begin
    head_channel_q <= head_channel;
    head_rest_q    <= read_mask_q & ~head_first;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      head_select_q[channel] <= head_channel == ChannelW'(channel);
    end
  end

  // RESEED HEAD
  // The FIFO head is decoded in the same two stages, so a reseed is also
  // issued three clocks after its arrival at the earliest.
  logic                seed_read_q;
  logic                seed_ready_q;
  logic [ChannelW-1:0] seed_channel_q;
  logic [Channels-1:0] seed_select_q;

  always_ff @(posedge clk) begin
    seed_channel_q <= payload_head.channel;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      seed_select_q[channel] <= payload_head.channel == ChannelW'(channel);
    end
  end

  // RESEEDS AHEAD OF A DUMP
  // A dump waits for the reseeds of its own channel that arrived before it.
  // ahead_q counts them from the dump's arrival, and a channel has at most
  // one dump waiting, so the count belongs to that dump.
  logic [   PendW-1:0] seeds_q [Channels];  // reseeds of the channel waiting
  logic [   PendW-1:0] ahead_q [Channels];
  logic [Channels-1:0] behind;
  logic [Channels-1:0] waiting;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      behind[channel]  = ahead_q[channel] != '0;
      waiting[channel] = seeds_q[channel] != '0;
    end
  end

  // ISSUE
  // A waiting dump goes first unless the reseed it waits for is still in the
  // FIFO. A reseed is therefore issued only while no dump waits or the head
  // dump is behind a reseed of its own channel, which the FIFO order reaches
  // first. A busy head holds back both.
  logic             head_behind;
  logic             head_blocked;
  logic             seed_turn;
  logic             issue_dump;
  logic             issue_seed;
  logic [WaitW-1:0] wait_q;
  logic             pop;

  assign head_behind     = |(behind & head_select_q);
  assign head_blocked    = |(busy_i & head_select_q);
  assign seed_turn       = !head_valid || (head_ready_q && head_behind);
  assign issue_dump      = wait_q == '0 && head_ready_q && !head_behind && !head_blocked;
  assign issue_seed      = wait_q == '0 && seed_ready_q && seed_turn;
  assign pop             = issue_dump && head_rest_q == '0;
  assign payload_pop     = issue_seed;

  assign issue_o         = issue_dump || issue_seed;
  assign issue_reseed_o  = issue_seed;
  assign issue_channel_o = seed_turn ? seed_channel_q : head_channel_q;
  assign issue_select_o  = seed_turn ? seed_select_q : head_select_q;
  assign issue_data_o    = payload_head;
  assign issue_clear_o   = !(|(waiting & head_select_q));
  assign empty_o         = !head_valid;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_group) begin
      mask_q[tail_q] <= arrive_mask;
      slot_q[tail_q] <= arrive_slot;
    end
    if (issue_dump && !pop) begin
      mask_q[head_q] <= head_rest_q;
    end
  end

  // A dump's count is taken from the reseeds waiting at its arrival, less
  // one issued in that clock. A reseed of the same clock arrives after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        seeds_q[channel] <= '0;
        ahead_q[channel] <= '0;
      end
    end else begin
      for (int unsigned engine = 0; engine < Engines; engine++) begin
        for (int unsigned slot = 0; slot < SlotsPerSample; slot++) begin
          logic [ChanW-1:0] channel;
          logic             seed_in;
          logic             seed_out;
          logic             dump_in;
          channel  = ChanW'(engine * SlotsPerSample + slot);
          dump_in  = event_i[engine].dump && event_i[engine].slot == SlotW'(slot);
          seed_in  = push_reseed && reseed_i.channel == ChannelW'(channel);
          seed_out = issue_seed && seed_select_q[channel];
          seeds_q[channel] <= seeds_q[channel] + PendW'(seed_in) - PendW'(seed_out);
          if (dump_in) begin
            ahead_q[channel] <= seeds_q[channel] - PendW'(seed_out);
          end else if (seed_out && ahead_q[channel] != '0) begin
            ahead_q[channel] <= ahead_q[channel] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      level_q      <= '0;
      wait_q       <= '0;
      read_valid_q <= 1'b0;
      head_ready_q <= 1'b0;
      seed_read_q  <= 1'b0;
      seed_ready_q <= 1'b0;
    end else begin
      read_valid_q <= head_valid && !issue_dump;
      head_ready_q <= read_valid_q && !issue_dump;
      seed_read_q  <= payload_valid && !issue_seed;
      seed_ready_q <= seed_read_q && !issue_seed;
      tail_q       <= tail_q + IndexW'(push_group);
      head_q       <= head_q + IndexW'(pop);
      level_q      <= level_q + LevelW'(push_group) - LevelW'(pop);
      if (issue_o) begin
        wait_q <= WaitW'(Interval - 1);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(level_q) + 32'(push_group) - 32'(pop) <= Depth)
  else $error("loop queue overflow");

  a_payload_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_reseed |-> payload_ready)
  else $error("reseed payload FIFO overflow");

  a_payload_matches :
  assert property (@(posedge clk) disable iff (!rst_n) seed_ready_q |-> payload_valid)
  else $error("reseed stage without its payload");

  a_behind_has_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_ready_q && head_behind |-> seed_ready_q || seed_read_q || payload_valid)
  else $error("dump waits for a reseed that is not in the FIFO");

  a_one_slot_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) push_group |-> slot_matches(arrive_slot))
  else $error("engines dumped in different slots in one clock");

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_dump && issue_seed))
  else $error("a dump and a reseed issued in one clock");

  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue_o |=> !issue_o [* (Interval - 1)])
  else $error("two issues closer than the service interval");

  a_reseed_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    reseed_valid_i && !reseed_ready_o |=> reseed_valid_i && $stable(
      reseed_i
  ))
  else $error("reseed withdrawn before it was taken");

  function automatic logic slot_matches(logic [SlotW-1:0] slot);
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      if (event_i[engine].dump && event_i[engine].slot != slot) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
