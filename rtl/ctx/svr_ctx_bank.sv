// Control state, generation and epoch counters of the three channels of one engine.
module svr_ctx_bank #(
    parameter type event_t = svr_pkg::svr_eng_event_t,
    localparam int unsigned Slots = svr_pkg::SlotsPerSample,
    localparam int unsigned GenW = svr_pkg::GenW
) (
    input logic clk,
    input logic rst_n,
    input logic [Slots-1:0] sample_tick_i,  // one-hot, the slot served in this clock
    input logic tic_start_i,
    input event_t event_i,  // from the engine, a clock late
    input logic event_before_tic_i,  // the event's sample is at or before the last TIC
    input logic [Slots-1:0] op_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the channel and start sample are used outside
    input svr_ctx_pkg::svr_chan_op_t op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Slots-1:0] sync_valid_i,
    input logic [GenW-1:0] sync_gen_i,
    input logic [7:0] sync_primary_i,
    input logic sync_bit_i,
    input logic sync_secondary_i,
    input logic [Slots-1:0] reseed_loaded_i,  // the channel's message entered the output register
    input logic [Slots-1:0] reseed_sent_i,  // the channel's reseed handshake
    input logic [GenW-1:0] reseed_gen_i,
    input logic [Slots-1:0][3:0] lock_status_i,
    output logic [Slots-1:0] reseed_req_o,
    output svr_ctx_pkg::svr_chan_state_t [Slots-1:0] state_o
);

  import svr_ctx_pkg::*;

  localparam int unsigned FenceW = $clog2(FenceSamples + 1);

  typedef struct packed {
    logic              running;
    logic              start_pending;
    logic              commit_armed;
    logic              commit_wait;       // commit took effect, reseed not yet sent
    logic              reseed_req;
    logic [FenceW-1:0] fence;
    logic [GenW-1:0]   gen;
    svr_loop_cfg_t     loops;
    svr_loop_cfg_t     loops_pending;
    svr_epoch_t        moduli;
    svr_epoch_t        moduli_pending;
    svr_epoch_t        epoch;
    svr_epoch_t        tic_epoch;
    logic              bit_sync;
    logic              secondary_sync;
    svr_chan_flags_t   flags;
    logic              stale_since_dump;  // refused since the last dump
    svr_epoch_t        dump_epoch;
    logic              dump_stale;
  } entry_t;

  entry_t     [ Slots-1:0] entry_q;
  entry_t     [ Slots-1:0] entry_d;

  // Event lane
  logic       [ Slots-1:0] lane_select;
  entry_t                  lane;
  logic                    event_hit;
  logic                    event_live;
  logic                    event_committed;
  logic                    start_first;
  logic                    commit_now;
  logic                    event_advance;
  logic                    event_before_tic;
  svr_epoch_t              lane_epoch;
  svr_epoch_t              lane_tic_epoch;
  logic       [  GenW-1:0] lane_gen;

  // Fence, operation, sync and reseed lanes
  logic       [FenceW-1:0] fence_now;
  logic       [FenceW-1:0] fence_next;
  logic       [  GenW-1:0] gen_after_event  [Slots];
  logic       [  GenW-1:0] op_gen;
  logic       [  GenW-1:0] sync_chan_gen;
  logic                    sync_current;
  logic       [  GenW-1:0] reseed_chan_gen;
  logic                    reseed_current;
  logic                    op_start;
  logic                    op_arm;
  logic                    op_stop;
  logic                    op_stale;
  logic                    op_clear;

  // Epoch counters count up to a modulus and wrap to zero. A modulus of zero
  // counts the full 256 states.
  function automatic svr_epoch_t advance(svr_epoch_t count, svr_epoch_t modulus);
    svr_epoch_t result;
    logic [8:0] primary_next;
    logic [8:0] secondary_next;
    logic [8:0] primary_limit;
    logic [8:0] secondary_limit;
    primary_next    = {1'b0, count.primary} + 9'd1;
    secondary_next  = {1'b0, count.secondary} + 9'd1;
    primary_limit   = (modulus.primary == '0) ? 9'd256 : {1'b0, modulus.primary};
    secondary_limit = (modulus.secondary == '0) ? 9'd256 : {1'b0, modulus.secondary};
    result          = count;
    if (primary_next >= primary_limit) begin
      result.primary   = '0;
      result.secondary = (secondary_next >= secondary_limit) ? '0 : secondary_next[7:0];
    end else begin
      result.primary = primary_next[7:0];
    end
    return result;
  endfunction

  function automatic svr_epoch_t apply_event(svr_epoch_t count, logic first, logic advance_count,
                                             svr_epoch_t modulus);
    if (first) begin
      return '0;
    end else if (advance_count) begin
      return advance(count, modulus);
    end
    return count;
  endfunction

  // ENGINE EVENT
  // The engine reports one channel per clock, so the event logic is shared by
  // the three channels and reads the entry of the event's slot. Events
  // inside the fence that follows a start belong to the channel's previous
  // use, which the engine ran until the start reached it, so they are
  // ignored. A committed event after the fence with the start pending is
  // the start's first epoch. A stop leaves the start pending, because the
  // engine may run the first epoch before it takes the stop and its event
  // then arrives after the stop.
  always_comb begin
    lane = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      lane_select[slot] = event_i.valid && event_i.slot == svr_pkg::SlotW'(slot);
      lane = lane | (entry_q[slot] & {$bits(entry_t) {lane_select[slot]}});
    end
  end

  assign event_hit        = |lane_select;
  assign event_live       = event_hit && !(lane.start_pending && lane.fence != '0);
  assign event_committed  = event_live && event_i.committed;
  assign start_first      = event_committed && lane.start_pending;
  assign commit_now       = event_committed && !lane.start_pending && lane.commit_armed;
  assign event_advance    = event_live && event_i.epoch;
  assign event_before_tic = event_live && event_before_tic_i;
  assign lane_epoch       = apply_event(lane.epoch, start_first, event_advance, lane.moduli);
  assign lane_tic_epoch   = apply_event(lane.tic_epoch, start_first, event_advance, lane.moduli);
  assign lane_gen         = commit_now ? lane.gen + 1'b1 : lane.gen;

  // FENCE
  // Each channel counts the samples of its fence in its own slot clock
  always_comb begin
    fence_now = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      fence_now = fence_now | (entry_q[slot].fence & {FenceW{sample_tick_i[slot]}});
    end
  end
  assign fence_next = (fence_now != '0) ? fence_now - 1'b1 : fence_now;

  // OPERATION, SYNC AND RESEED
  // At most one channel of the bank takes each of them in a clock
  assign op_start = op_i.op == OpStart;
  assign op_arm = op_i.op == OpArm;
  assign op_stop = op_i.op == OpStop;
  assign op_stale = op_i.op == OpStale;
  assign op_clear = op_i.op == OpClearFlags;

  always_comb begin
    logic [GenW-1:0] op_base;
    op_base         = '0;
    sync_chan_gen   = '0;
    reseed_chan_gen = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      gen_after_event[slot] = lane_select[slot] ? lane_gen : entry_q[slot].gen;
      op_base               = op_base | (gen_after_event[slot] & {GenW{op_valid_i[slot]}});
      sync_chan_gen         = sync_chan_gen | (entry_q[slot].gen & {GenW{sync_valid_i[slot]}});
      reseed_chan_gen       = reseed_chan_gen | (entry_q[slot].gen & {GenW{reseed_sent_i[slot]}});
    end
    op_gen = op_base + 1'b1;
  end

  assign sync_current   = sync_gen_i == sync_chan_gen;
  assign reseed_current = reseed_gen_i == reseed_chan_gen;

  // NEXT STATE
  // An engine event is applied first, then a reseed handshake, then a sync
  // and the operation from the register block. A flag raised in the clock of
  // its clearing write stays set. The dump info is taken at every dump the
  // engine writes, also inside the fence, and a stale write refused in the
  // clock of a dump counts for the next.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      entry_t          current;
      entry_t          next;
      logic            event_here;
      logic            commit_here;
      logic            start_here;
      logic            arm_here;
      logic            stop_here;
      logic            stale_here;
      logic            gen_change;
      logic            sync_apply;
      svr_epoch_t      epoch_after_event;
      svr_chan_flags_t flags_set;

      current           = entry_q[slot];
      next              = current;
      event_here        = lane_select[slot];
      commit_here       = event_here && commit_now;
      start_here        = op_valid_i[slot] && op_start;
      arm_here          = op_valid_i[slot] && op_arm;
      stop_here         = op_valid_i[slot] && op_stop;
      stale_here        = op_valid_i[slot] && op_stale;
      gen_change        = commit_here || start_here || stop_here;
      sync_apply        = sync_valid_i[slot] && sync_current && !gen_change;
      epoch_after_event = event_here ? lane_epoch : current.epoch;

      // Control state
      next.gen          = (start_here || stop_here) ? op_gen : gen_after_event[slot];
      if (sample_tick_i[slot]) begin
        next.fence = fence_next;
      end
      if (event_here && start_first) begin
        next.start_pending = 1'b0;
      end

      // The message took the state from before this clock, so a request
      // raised in this clock stays for a message of its own
      if (reseed_loaded_i[slot]) begin
        next.reseed_req = 1'b0;
      end
      if (reseed_sent_i[slot] && reseed_current) begin
        next.commit_wait = 1'b0;
      end

      if (commit_here) begin
        next.commit_armed = 1'b0;
        next.commit_wait  = 1'b1;
        next.reseed_req   = 1'b1;
        next.loops        = current.loops_pending;
        next.moduli       = current.moduli_pending;
      end

      if (gen_change) begin
        next.bit_sync       = 1'b0;
        next.secondary_sync = 1'b0;
      end else if (sync_apply) begin
        next.bit_sync       = sync_bit_i;
        next.secondary_sync = sync_secondary_i;
      end

      if (start_here) begin
        next.running       = 1'b1;
        next.start_pending = 1'b1;
        next.commit_armed  = 1'b0;
        next.commit_wait   = 1'b0;
        next.reseed_req    = 1'b1;
        next.fence         = FenceW'(FenceSamples);
        next.loops         = op_i.loops;
        next.moduli        = op_i.moduli;
      end
      if (arm_here) begin
        next.commit_armed   = 1'b1;
        next.loops_pending  = op_i.loops;
        next.moduli_pending = op_i.moduli;
      end
      if (stop_here) begin
        next.running       = 1'b0;
        next.commit_armed  = 1'b0;
        next.commit_wait   = 1'b0;
        next.reseed_req    = 1'b1;
      end

      // Flags and dump info
      flags_set           = '0;
      flags_set.overrun   = event_here && event_i.overrun;
      flags_set.saturated = event_here && event_i.saturated;
      flags_set.stale     = stale_here;
      if (op_valid_i[slot] && op_clear) begin
        next.flags = (current.flags & ~op_i.clear) | flags_set;
      end else begin
        next.flags = current.flags | flags_set;
      end

      if (event_here && event_i.dump) begin
        next.dump_epoch       = epoch_after_event;
        next.dump_stale       = current.stale_since_dump;
        next.stale_since_dump = stale_here;
      end else if (stale_here) begin
        next.stale_since_dump = 1'b1;
      end

      // Epoch counters. The TIC copies take the live count and bank at the
      // TIC sample and then follow every event of that sample or earlier
      // that the engine pipeline still delivers. Starts and syncs after the
      // TIC leave them alone.
      if (start_here) begin
        next.epoch = '0;
      end else if (sync_apply) begin
        next.epoch = {epoch_after_event.secondary, sync_primary_i};
      end else begin
        next.epoch = epoch_after_event;
      end

      if (tic_start_i) begin
        next.tic_epoch = epoch_after_event;
      end else if (event_here && event_before_tic) begin
        next.tic_epoch = lane_tic_epoch;
      end

      entry_d[slot] = next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      reseed_req_o[slot] = entry_q[slot].reseed_req;
      state_o[slot] = '0;
      state_o[slot].running = entry_q[slot].running;
      state_o[slot].commit_pending = entry_q[slot].commit_armed || entry_q[slot].commit_wait;
      state_o[slot].start_pending = entry_q[slot].start_pending && entry_q[slot].running;
      state_o[slot].gen = entry_q[slot].gen;
      state_o[slot].loops = entry_q[slot].loops;
      state_o[slot].lock = {
        lock_status_i[slot][3] || entry_q[slot].secondary_sync,
        lock_status_i[slot][2] || entry_q[slot].bit_sync,
        lock_status_i[slot][1:0]
      };
      state_o[slot].flags = entry_q[slot].flags;
      state_o[slot].epoch = entry_q[slot].epoch;
      state_o[slot].tic_epoch = entry_q[slot].tic_epoch;
      state_o[slot].dump_epoch = entry_q[slot].dump_epoch;
      state_o[slot].dump_stale = entry_q[slot].dump_stale;
    end
  end

  // Only the timing and kind of an event matter here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_event;
  assign unused_event = ^{event_i.chip, event_i.sample};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) event_i.valid |-> event_hit)
  else $error("engine event for a slot that does not exist");

  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(op_valid_i) && $onehot0(sync_valid_i) && $onehot0(reseed_sent_i) &&
      $onehot0(sample_tick_i))
  else $error("two channels of one bank take an operation, sync, reseed or fence tick at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      event_hit |-> !(event_i.dump && event_i.overrun) && (event_i.dump || !event_i.saturated))
  else $error("engine event with a dump and an overrun, or a saturation without a dump");

  for (genvar slot = 0; slot < Slots; slot++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        !(entry_q[slot].start_pending && entry_q[slot].commit_armed))
    else $error("start and commit pending together");

    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid_i[slot] && op_arm |-> entry_q[slot].running && !entry_q[slot].commit_armed &&
        !entry_q[slot].commit_wait && !entry_q[slot].start_pending)
    else $error("arm applied to a channel that cannot take it");

    // Until the engine takes a stop, a start past its fence can only reach
    // its first epoch
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_select[slot] && !entry_q[slot].running && entry_q[slot].start_pending &&
        entry_q[slot].fence == '0 |-> !event_i.dump && (!event_i.epoch || event_i.committed))
    else $error("event other than the first epoch for a stopped channel with its start pending");

    // A host operation and an engine event of one channel in one clock
    // must both take effect, in the order the register map gives.
    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid_i[slot] && op_clear && lane_select[slot] && (event_i.overrun || event_i.saturated)
        |=> (entry_q[slot].flags & {1'b0, $past(event_i.saturated), $past(event_i.overrun)}) ==
            {1'b0, $past(event_i.saturated), $past(event_i.overrun)})
    else $error("flag of an engine event lost to a clearing write in its clock");

    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid_i[slot] && op_stale && lane_select[slot] && event_i.dump
        |=> entry_q[slot].stale_since_dump &&
            entry_q[slot].dump_stale == $past(entry_q[slot].stale_since_dump))
    else $error("stale write in the clock of a dump not kept for the next dump");

    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid_i[slot] && (op_start || op_stop) && lane_select[slot] && commit_now
        |=> entry_q[slot].gen == $past(entry_q[slot].gen) + GenW'(2))
    else $error("commit epoch lost to a start or stop in its clock");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
