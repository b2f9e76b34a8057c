// Window presentation of one engine, in step with the slot, and the check that no arm can read an absent word.
module svr_code_view
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter type event_t  = svr_eng_event_t,
    parameter type window_t = svr_window_t
) (
    input logic clk,
    input logic rst_n,

    input logic   [SlotW-1:0] slot_ahead_i,  // slot of the clock before last
    /* verilator lint_off UNUSEDSIGNAL */  // the slot, commit flag and chip are used
    input event_t             event_i,       // as it arrives
    input event_t             event_held_i,  // one clock later
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        [SlotsPerSample-1:0] running_i,
    input logic        [SlotsPerSample-1:0] pending_i,
    input logic        [SlotsPerSample-1:0] fresh_i,
    input logic        [         ChipW-1:0] chip_i     [SlotsPerSample],
    input svr_window_t                      cur_view_i [SlotsPerSample],
    input svr_window_t                      next_view_i[SlotsPerSample],

    output window_t window_o,
    output logic    miss_o
);

  localparam int unsigned Needed = 3;  // chip behind, at and ahead of the prompt
  localparam int unsigned Copies = 4;

  // NEXT SLOT
  // The one-hot select of the next slot drives both views of three channels
  // and is kept in four copies. Each copy is a ring of its own that turns
  // with the slot and is reloaded from the registered slot only after it was
  // found out of step. A decode of the slot would be the same flop in every
  // engine, and synthesis merges such flops into one net of thousands of
  // loads.
  logic [SlotsPerSample-1:0] sel_q          [Copies];
  logic [SlotsPerSample-1:0] slot_sel       [Copies];
  logic [SlotsPerSample-1:0] slot_ahead_hot;
  logic                      resync_q;

  always_comb begin
    slot_ahead_hot = '0;
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      slot_ahead_hot[slot] = slot_ahead_i == SlotW'(slot);
    end
  end

  function automatic logic [SlotsPerSample-1:0] turned(logic [SlotsPerSample-1:0] ring);
    return {ring[SlotsPerSample-2:0], ring[SlotsPerSample-1]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q <= 1'b1;
      for (int copy = 0; copy < Copies; copy++) begin
        sel_q[copy] <= '0;
      end
    end else begin
      resync_q <= turned(sel_q[0]) != slot_ahead_hot;
      for (int copy = 0; copy < Copies; copy++) begin
        sel_q[copy] <= resync_q ? slot_ahead_hot : turned(sel_q[copy]);
      end
    end
  end

  assign slot_sel = sel_q;

  // EVENTS OF THE NEXT SLOT
  // A commit whose event arrives in this clock or the last one has not
  // reached the channel state yet, so the view after the commit is shown.
  // Only the commit flag and the chip are decoded from the event port, and
  // both go straight into registers.
  logic             event_hit;
  logic             held_hit;
  logic             commit_now;
  logic [ChipW-1:0] event_chip;

  always_comb begin
    event_hit = 1'b0;
    held_hit  = 1'b0;
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      if (slot_sel[3][slot] && event_i.slot == SlotW'(slot)) begin
        event_hit = event_i.valid;
      end
      if (slot_sel[3][slot] && event_held_i.slot == SlotW'(slot)) begin
        held_hit = event_held_i.valid;
      end
    end
    commit_now = (event_hit && event_i.committed) || (held_hit && event_held_i.committed);
    event_chip = event_hit ? event_i.chip : event_held_i.chip;
  end

  // VIEWS
  // Both views of the next slot are registered, and the registered commit
  // flag picks one at the output.
  svr_window_t             cur_pick;
  svr_window_t             next_pick;
  logic                    running_pick;
  logic                    pending_pick;
  logic                    fresh_pick;
  logic        [ChipW-1:0] chip_pick;

  always_comb begin
    cur_pick     = '0;
    next_pick    = '0;
    running_pick = 1'b0;
    pending_pick = 1'b0;
    fresh_pick   = 1'b0;
    chip_pick    = '0;
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      if (slot_sel[0][slot]) begin
        cur_pick.pilot = cur_pick.pilot | cur_view_i[slot].pilot;
      end
      if (slot_sel[1][slot]) begin
        cur_pick.data        = cur_pick.data | cur_view_i[slot].data;
        cur_pick.length      = cur_pick.length | cur_view_i[slot].length;
        cur_pick.length_next = cur_pick.length_next | cur_view_i[slot].length_next;
      end
      if (slot_sel[2][slot]) begin
        next_pick.pilot = next_pick.pilot | next_view_i[slot].pilot;
      end
      if (slot_sel[3][slot]) begin
        next_pick.data        = next_pick.data | next_view_i[slot].data;
        next_pick.length      = next_pick.length | next_view_i[slot].length;
        next_pick.length_next = next_pick.length_next | next_view_i[slot].length_next;
        running_pick          = running_pick | running_i[slot];
        pending_pick          = pending_pick | pending_i[slot];
        fresh_pick            = fresh_pick | fresh_i[slot];
        chip_pick             = chip_pick | chip_i[slot];
      end
    end
  end

  svr_window_t              cur_view_q;
  svr_window_t              next_view_q;
  logic        [Copies-1:0] commit_q;
  logic        [Copies-1:0] commit_flag;
  logic                     hit_q;
  logic        [ ChipW-1:0] event_chip_q;
  logic                     running_q;
  logic                     pending_q;
  logic                     fresh_q;
  logic        [ ChipW-1:0] chip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_view_q   <= '0;
      next_view_q  <= '0;
      commit_q     <= 4'b1010;
      hit_q        <= 1'b0;
      event_chip_q <= '0;
      running_q    <= 1'b0;
      pending_q    <= 1'b0;
      fresh_q      <= 1'b0;
      chip_q       <= '0;
    end else begin
      cur_view_q   <= cur_pick;
      next_view_q  <= next_pick;
      commit_q     <= {!commit_now, !commit_now, commit_now, commit_now};
      hit_q        <= event_hit || held_hit;
      event_chip_q <= event_chip;
      running_q    <= running_pick;
      pending_q    <= pending_pick;
      fresh_q      <= fresh_pick;
      chip_q       <= chip_pick;
    end
  end

  assign commit_flag = {~commit_q[3], ~commit_q[2], commit_q[1], commit_q[0]};

  // OUTPUT
  svr_window_t shown;

  always_comb begin
    shown.pilot       = commit_flag[0] ? next_view_q.pilot : cur_view_q.pilot;
    shown.data        = commit_flag[1] ? next_view_q.data : cur_view_q.data;
    shown.length      = commit_flag[2] ? next_view_q.length : cur_view_q.length;
    shown.length_next = commit_flag[2] ? next_view_q.length_next : cur_view_q.length_next;
  end

  assign window_o = shown;

  // WORDS NEEDED
  // Checked one clock after the window is shown, on a copy of its tags.
  logic [       ChipW-1:0] chip;
  logic                    fresh;
  logic                    check;
  logic [CodeWordIdxW-1:0] need_word[Needed];
  logic [      Needed-1:0] need_on;

  always_comb begin
    chip         = hit_q ? event_chip_q : chip_q;
    fresh        = commit_flag[3] || (fresh_q && (!hit_q || chip == '0));
    check        = commit_flag[3] ? pending_q : running_q;
    need_word[0] = word_of(chip_before(chip, shown.length));
    need_word[1] = word_of(chip);
    need_word[2] = word_of(chip_after(chip, shown.length));
    need_on      = {2'b11, !fresh};
  end

  logic                    check_q;
  logic [CodeWordIdxW-1:0] need_word_q   [  Needed];
  logic [      Needed-1:0] need_on_q;
  logic [    WinWords-1:0] pilot_valid_q;
  logic [    WinWords-1:0] data_valid_q;
  logic [CodeWordIdxW-1:0] pilot_index_q [WinWords];
  logic [CodeWordIdxW-1:0] data_index_q  [WinWords];
  logic                    miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q       <= 1'b0;
      need_on_q     <= '0;
      pilot_valid_q <= '0;
      data_valid_q  <= '0;
      for (int need = 0; need < Needed; need++) begin
        need_word_q[need] <= '0;
      end
      for (int place = 0; place < WinWords; place++) begin
        pilot_index_q[place] <= '0;
        data_index_q[place]  <= '0;
      end
    end else begin
      check_q     <= check;
      need_on_q   <= need_on;
      need_word_q <= need_word;
      for (int place = 0; place < WinWords; place++) begin
        pilot_valid_q[place] <= shown.pilot[place].valid;
        data_valid_q[place]  <= shown.data[place].valid;
        pilot_index_q[place] <= shown.pilot[place].index;
        data_index_q[place]  <= shown.data[place].index;
      end
    end
  end

  // CHECK
  logic [Needed-1:0] pilot_found;
  logic [Needed-1:0] data_found;
  logic              missing;

  always_comb begin
    pilot_found = '0;
    data_found  = '0;
    for (int need = 0; need < Needed; need++) begin
      for (int place = 0; place < WinWords; place++) begin
        if (pilot_valid_q[place] && pilot_index_q[place] == need_word_q[need]) begin
          pilot_found[need] = 1'b1;
        end
        if (data_valid_q[place] && data_index_q[place] == need_word_q[need]) begin
          data_found[need] = 1'b1;
        end
      end
    end
    missing = check_q && (need_on_q & ~(pilot_found & data_found)) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= missing;
    end
  end

  assign miss_o = miss_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(event_hit && held_hit))
  else $error("two events of one slot within two clocks");

  logic primed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else begin
      primed_q <= 1'b1;
    end
  end

  // The rings settle within three clocks of reset, and the commit flags
  // differ only in the first clock
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != 2'd3) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) primed_q |->
      commit_q[0] == commit_q[1] && commit_q[0] == !commit_q[2] && commit_q[0] == !commit_q[3])
  else $error("copies of the commit flag differ");

  assert property (@(posedge clk) disable iff (!rst_n) settle_q == 2'd3 |->
      !resync_q && sel_q[0] == sel_q[1] && sel_q[0] == sel_q[2] && sel_q[0] == sel_q[3]
      && $onehot(
      sel_q[0]
  ))
  else $error("next-slot ring out of step");

  // The window was presented in the clock before
  assert property (@(posedge clk) disable iff (!rst_n) !missing)
  else $error("window of a running channel presented without a word its arms read");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
