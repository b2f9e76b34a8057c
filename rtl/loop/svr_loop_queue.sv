// Dump and reseed queue in arrival order, issuing one entry per service interval.
module svr_loop_queue
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type eng_event_t = svr_eng_event_t,
    parameter type reseed_t = svr_reseed_t,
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
    output logic                   empty_o
);

  localparam int unsigned IndexW = $clog2(QueueDepth);
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);
  localparam int unsigned WaitW = $clog2(Interval);
  localparam int unsigned EngineIdxW = (Engines > 1) ? $clog2(Engines) : 1;

  // ENTRIES
  // A dump entry holds every dump of one clock as a mask of engines, all of
  // the same slot. A reseed entry takes its payload from the side FIFO.
  logic               kind_q      [QueueDepth];  // 1 for a reseed
  logic [Engines-1:0] mask_q      [QueueDepth];
  logic [  SlotW-1:0] slot_q      [QueueDepth];
  logic [ IndexW-1:0] head_q;
  logic [ IndexW-1:0] tail_q;
  logic [ LevelW-1:0] level_q;

  // ARRIVAL DECODE
  logic [Engines-1:0] arrive_mask;
  logic [  SlotW-1:0] arrive_slot;
  logic               push_group;
  logic               push_reseed;
  logic [ LevelW-1:0] pushes;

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
  assign pushes      = LevelW'(push_group) + LevelW'(push_reseed);

  // RESEED PAYLOAD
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

  // HEAD
  // The head entry is read into registers and decoded in the next clock, so
  // the issue decision is a register compare and one busy bit. The head only
  // changes at an issue or when the queue fills from empty, and either
  // leaves the two register stages stale for one clock each.
  logic                  head_valid;
  logic                  read_valid_q;   // the read stage holds the current head
  logic                  head_ready_q;   // the decoded stage holds the current head
  logic                  read_reseed_q;
  logic [   Engines-1:0] read_mask_q;
  logic [     SlotW-1:0] read_slot_q;
  logic [   Engines-1:0] head_first;
  logic [EngineIdxW-1:0] head_engine;
  logic [  ChannelW-1:0] head_channel;
  logic                  head_reseed_q;
  logic [  ChannelW-1:0] head_channel_q;
  logic [  Channels-1:0] head_select_q;  // the head's channel, one-hot
  logic [   Engines-1:0] head_rest_q;
  logic                  head_blocked;
  logic [     WaitW-1:0] wait_q;
  logic                  issue;
  logic                  pop;

  assign head_valid = level_q != '0;
  assign head_first = read_mask_q & (~read_mask_q + 1'b1);

  always_ff @(posedge clk) begin
    read_reseed_q <= kind_q[head_q];
    read_mask_q   <= mask_q[head_q];
    read_slot_q   <= slot_q[head_q];
  end

  always_comb begin
    head_engine = '0;
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      if (head_first[engine]) begin
        head_engine = EngineIdxW'(engine);
      end
    end
  end

  always_comb begin
    head_channel = ChannelW'(head_engine) * ChannelW'(SlotsPerSample) + ChannelW'(read_slot_q);
    if (read_reseed_q) begin
      head_channel = payload_head.channel;
    end
  end

  always_ff @(posedge clk) begin
    head_reseed_q  <= read_reseed_q;
    head_channel_q <= head_channel;
    head_rest_q    <= read_mask_q & ~head_first;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      head_select_q[channel] <= head_channel == ChannelW'(channel);
    end
  end

  assign head_blocked    = !head_reseed_q && |(busy_i & head_select_q);
  assign issue           = head_ready_q && wait_q == '0 && !head_blocked;
  assign pop             = issue && (head_reseed_q || head_rest_q == '0);
  assign payload_pop     = issue && head_reseed_q;

  assign issue_o         = issue;
  assign issue_reseed_o  = head_reseed_q;
  assign issue_channel_o = head_channel_q;
  assign issue_select_o  = head_select_q;
  assign issue_data_o    = payload_head;
  assign empty_o         = !head_valid;

  // STORAGE
  // The group of a clock is written before the reseed of the same clock.
  always_ff @(posedge clk) begin
    if (push_group) begin
      kind_q[tail_q] <= 1'b0;
      mask_q[tail_q] <= arrive_mask;
      slot_q[tail_q] <= arrive_slot;
    end
    if (push_reseed) begin
      kind_q[tail_q+IndexW'(push_group)] <= 1'b1;
      mask_q[tail_q+IndexW'(push_group)] <= '0;
      slot_q[tail_q+IndexW'(push_group)] <= '0;
    end
    if (issue && !pop) begin
      mask_q[head_q] <= head_rest_q;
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
    end else begin
      read_valid_q <= head_valid && !issue;
      head_ready_q <= read_valid_q && !issue;
      tail_q  <= tail_q + IndexW'(pushes);
      head_q  <= head_q + IndexW'(pop);
      level_q <= level_q + pushes - LevelW'(pop);
      if (issue) begin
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
    32'(level_q) + 32'(pushes) - 32'(pop) <= QueueDepth)
  else $error("loop queue overflow");

  a_payload_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_reseed |-> payload_ready)
  else $error("reseed payload FIFO overflow");

  a_payload_matches :
  assert property (@(posedge clk) disable iff (!rst_n) head_ready_q && head_reseed_q |-> payload_valid)
  else $error("reseed entry without its payload");

  a_one_slot_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) push_group |-> slot_matches(arrive_slot))
  else $error("engines dumped in different slots in one clock");

  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> !issue [* (Interval - 1)])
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
