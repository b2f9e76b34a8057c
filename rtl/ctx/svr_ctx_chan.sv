// Control state, generation and epoch counters of one channel.
module svr_ctx_chan #(
    parameter type event_t = svr_pkg::svr_eng_event_t,
    parameter int unsigned Slot = 0,
    localparam int unsigned GenW = svr_pkg::GenW
) (
    input logic clk,
    input logic rst_n,
    input logic sample_tick_i,  // one clock in every sample period
    input logic tic_start_i,
    input event_t event_i,  // from the channel's engine, a clock late
    input logic event_before_tic_i,  // the event's sample is at or before the last TIC
    input logic op_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the channel field is decoded outside
    input svr_ctx_pkg::svr_chan_op_t op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sync_valid_i,
    input logic [GenW-1:0] sync_gen_i,
    input logic [7:0] sync_primary_i,
    input logic sync_bit_i,
    input logic sync_secondary_i,
    input logic reseed_loaded_i,  // this channel's message entered the output register
    input logic reseed_sent_i,  // this channel's reseed handshake
    input logic [GenW-1:0] reseed_gen_i,
    input logic [3:0] lock_status_i,
    output logic reseed_req_o,
    output svr_ctx_pkg::svr_chan_state_t state_o
);

  import svr_ctx_pkg::*;

  localparam int unsigned FenceW = $clog2(FenceSamples + 1);

  logic                       running_q;
  logic                       start_pending_q;
  logic                       commit_armed_q;
  logic                       commit_wait_q;  // commit took effect, reseed not yet sent
  logic                       reseed_req_q;
  logic          [FenceW-1:0] fence_q;
  logic          [  GenW-1:0] gen_q;
  logic          [  GenW-1:0] gen_after_event;
  logic          [  GenW-1:0] gen_next;
  svr_loop_cfg_t              loops_q;
  svr_loop_cfg_t              loops_pending_q;
  svr_epoch_t                 moduli_q;
  svr_epoch_t                 moduli_pending_q;
  svr_epoch_t                 epoch_q;
  svr_epoch_t                 epoch_after_event;
  svr_epoch_t                 tic_epoch_q;
  logic                       bit_sync_q;
  logic                       secondary_sync_q;
  svr_chan_flags_t            flags_q;
  svr_chan_flags_t            flags_set;
  logic                       stale_since_dump_q;  // refused since the last dump
  svr_epoch_t                 dump_epoch_q;
  logic                       dump_stale_q;
  logic                       start_open_q;  // the last start was not stopped
  logic [svr_pkg::SampleW-1:0] start_sample_q;

  logic                       event_hit;
  logic                       event_live;
  logic                       event_committed;
  logic                       start_first;
  logic                       commit_now;
  logic                       event_advance;
  logic                       event_before_tic;
  logic                       event_dump;
  logic                       op_start;
  logic                       op_arm;
  logic                       op_stop;
  logic                       op_stale;
  logic                       op_clear;
  logic                       gen_change;
  logic                       sync_apply;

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
  // Events inside the fence that follows a start belong to the channel's
  // previous use, which the engine ran until the start reached it, so they
  // are ignored. A committed event after the fence with the start pending is
  // the start's first epoch.
  assign event_hit         = event_i.valid && event_i.slot == svr_pkg::SlotW'(Slot);
  assign event_live        = event_hit && !(start_pending_q && fence_q != '0);
  assign event_committed   = event_live && event_i.committed;
  assign start_first       = event_committed && start_pending_q;
  assign commit_now        = event_committed && !start_pending_q && commit_armed_q;
  assign event_advance     = event_live && event_i.epoch;
  assign event_before_tic  = event_live && event_before_tic_i;
  assign event_dump        = event_hit && event_i.dump;
  assign epoch_after_event = apply_event(epoch_q, start_first, event_advance, moduli_q);

  // HOST OPERATIONS
  assign op_start          = op_valid_i && op_i.op == OpStart;
  assign op_arm            = op_valid_i && op_i.op == OpArm;
  assign op_stop           = op_valid_i && op_i.op == OpStop;
  assign op_stale          = op_valid_i && op_i.op == OpStale;
  assign op_clear          = op_valid_i && op_i.op == OpClearFlags;

  assign gen_after_event   = commit_now ? gen_q + 1'b1 : gen_q;
  assign gen_next          = (op_start || op_stop) ? gen_after_event + 1'b1 : gen_after_event;
  assign gen_change        = gen_next != gen_q;
  assign sync_apply        = sync_valid_i && sync_gen_i == gen_q && !gen_change;

  // CONTROL STATE
  // Statements later in the block take priority: a reseed handshake is
  // applied before a commit that needs a new one, and host operations last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      start_pending_q  <= 1'b0;
      commit_armed_q   <= 1'b0;
      commit_wait_q    <= 1'b0;
      reseed_req_q     <= 1'b0;
      fence_q          <= '0;
      gen_q            <= '0;
      loops_q          <= '0;
      loops_pending_q  <= '0;
      moduli_q         <= '0;
      moduli_pending_q <= '0;
      bit_sync_q       <= 1'b0;
      secondary_sync_q <= 1'b0;
    end else begin
      gen_q <= gen_next;

      if (sample_tick_i && fence_q != '0) begin
        fence_q <= fence_q - 1'b1;
      end

      if (start_first) begin
        start_pending_q <= 1'b0;
      end

      // The message took the state from before this clock, so a request
      // raised in this clock stays for a message of its own
      if (reseed_loaded_i) begin
        reseed_req_q <= 1'b0;
      end
      if (reseed_sent_i && reseed_gen_i == gen_q) begin
        commit_wait_q <= 1'b0;
      end

      if (commit_now) begin
        commit_armed_q <= 1'b0;
        commit_wait_q  <= 1'b1;
        reseed_req_q   <= 1'b1;
        loops_q        <= loops_pending_q;
        moduli_q       <= moduli_pending_q;
      end

      if (gen_change) begin
        bit_sync_q       <= 1'b0;
        secondary_sync_q <= 1'b0;
      end else if (sync_apply) begin
        bit_sync_q       <= sync_bit_i;
        secondary_sync_q <= sync_secondary_i;
      end

      if (op_start) begin
        running_q       <= 1'b1;
        start_pending_q <= 1'b1;
        commit_armed_q  <= 1'b0;
        commit_wait_q   <= 1'b0;
        reseed_req_q    <= 1'b1;
        fence_q         <= FenceW'(FenceSamples);
        loops_q         <= op_i.loops;
        moduli_q        <= op_i.moduli;
      end
      if (op_arm) begin
        commit_armed_q   <= 1'b1;
        loops_pending_q  <= op_i.loops;
        moduli_pending_q <= op_i.moduli;
      end
      if (op_stop) begin
        running_q       <= 1'b0;
        start_pending_q <= 1'b0;
        commit_armed_q  <= 1'b0;
        commit_wait_q   <= 1'b0;
        reseed_req_q    <= 1'b1;
      end
    end
  end

  // LAST START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_open_q   <= 1'b0;
      start_sample_q <= '0;
    end else if (op_start) begin
      start_open_q   <= 1'b1;
      start_sample_q <= op_i.start_sample;
    end else if (op_stop) begin
      start_open_q <= 1'b0;
    end
  end

  // FLAGS AND DUMP INFO
  // A flag raised in the clock of its clearing write stays set. The dump
  // info is taken at every dump the engine writes, also inside the fence,
  // and a stale write refused in the clock of a dump counts for the next.
  always_comb begin
    flags_set           = '0;
    flags_set.overrun   = event_hit && event_i.overrun;
    flags_set.saturated = event_hit && event_i.saturated;
    flags_set.stale     = op_stale;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q            <= '0;
      stale_since_dump_q <= 1'b0;
      dump_epoch_q       <= '0;
      dump_stale_q       <= 1'b0;
    end else begin
      if (op_clear) begin
        flags_q <= (flags_q & ~op_i.clear) | flags_set;
      end else begin
        flags_q <= flags_q | flags_set;
      end

      if (event_dump) begin
        dump_epoch_q       <= epoch_after_event;
        dump_stale_q       <= stale_since_dump_q;
        stale_since_dump_q <= op_stale;
      end else if (op_stale) begin
        stale_since_dump_q <= 1'b1;
      end
    end
  end

  // EPOCH COUNTERS
  // The TIC copies take the live count and bank at the TIC sample and then
  // follow every event of that sample or earlier that the engine pipeline
  // still delivers. Starts and syncs after the TIC leave them alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q     <= '0;
      tic_epoch_q <= '0;
    end else begin
      if (op_start) begin
        epoch_q <= '0;
      end else if (sync_apply) begin
        epoch_q <= {epoch_after_event.secondary, sync_primary_i};
      end else begin
        epoch_q <= epoch_after_event;
      end

      if (tic_start_i) begin
        tic_epoch_q <= epoch_after_event;
      end else if (event_before_tic) begin
        tic_epoch_q <= apply_event(tic_epoch_q, start_first, event_advance, moduli_q);
      end
    end
  end

  // OUTPUTS
  assign reseed_req_o = reseed_req_q;

  always_comb begin
    state_o = '0;
    state_o.running = running_q;
    state_o.commit_pending = commit_armed_q || commit_wait_q;
    state_o.start_pending = start_pending_q;
    state_o.gen = gen_q;
    state_o.loops = loops_q;
    state_o.lock = {
      lock_status_i[3] || secondary_sync_q, lock_status_i[2] || bit_sync_q, lock_status_i[1:0]
    };
    state_o.flags = flags_q;
    state_o.epoch = epoch_q;
    state_o.tic_epoch = tic_epoch_q;
    state_o.dump_epoch = dump_epoch_q;
    state_o.dump_stale = dump_stale_q;
    state_o.start_open = start_open_q;
    state_o.start_sample = start_sample_q;
  end

  // Only the timing and kind of an event matter here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_event;
  assign unused_event = ^{event_i.chip, event_i.sample};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(start_pending_q && commit_armed_q))
  else $error("start and commit pending together");

  assert property (@(posedge clk) disable iff (!rst_n) op_arm |-> running_q && !commit_armed_q &&
                   !commit_wait_q && !start_pending_q)
  else $error("arm applied to a channel that cannot take it");

  assert property (@(posedge clk) disable iff (!rst_n) start_pending_q |-> running_q)
  else $error("start pending on a stopped channel");

  assert property (@(posedge clk) disable iff (!rst_n)
      event_hit |-> !(event_i.dump && event_i.overrun) && (event_i.dump || !event_i.saturated))
  else $error("engine event with a dump and an overrun, or a saturation without a dump");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
