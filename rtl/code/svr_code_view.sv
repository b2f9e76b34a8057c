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

    input logic   [SlotW-1:0] slot_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the slot, commit flag and chip are used
    input event_t             event_i,      // as it arrives
    input event_t             event_held_i, // one clock later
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

  logic        [       SlotW-1:0] slot_next;
  logic                           event_hit;
  logic                           held_hit;
  logic                           commit_now;
  logic        [       ChipW-1:0] chip;
  logic                           fresh;
  logic                           check;
  svr_window_t                    view;
  logic        [CodeWordIdxW-1:0] need_word  [Needed];
  logic        [      Needed-1:0] need_on;

  svr_window_t                    window_q;
  logic                           check_q;
  logic        [CodeWordIdxW-1:0] need_word_q[Needed];
  logic        [      Needed-1:0] need_on_q;
  logic                           miss_q;

  // NEXT SLOT
  // The window of a slot is registered in the clock before it. A commit
  // whose event arrives in this clock or the last one has not reached the
  // channel state yet, so the view after the commit is taken instead.
  assign slot_next  = (slot_i == SlotW'(SlotsPerSample - 1)) ? '0 : slot_i + 1'b1;
  assign event_hit  = event_i.valid && event_i.slot == slot_next;
  assign held_hit   = event_held_i.valid && event_held_i.slot == slot_next;
  assign commit_now = (event_hit && event_i.committed) || (held_hit && event_held_i.committed);

  always_comb begin
    if (event_hit) begin
      chip = event_i.chip;
    end else if (held_hit) begin
      chip = event_held_i.chip;
    end else begin
      chip = chip_i[slot_next];
    end

    if (commit_now) begin
      view  = next_view_i[slot_next];
      fresh = 1'b1;
      check = pending_i[slot_next];
    end else begin
      view  = cur_view_i[slot_next];
      fresh = fresh_i[slot_next] && (!(event_hit || held_hit) || chip == '0);
      check = running_i[slot_next];
    end

    need_word[0] = word_of(chip_before(chip, view.length));
    need_word[1] = word_of(chip);
    need_word[2] = word_of(chip_after(chip, view.length));
    need_on      = {2'b11, !fresh};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q  <= '0;
      check_q   <= 1'b0;
      need_on_q <= '0;
      for (int need = 0; need < Needed; need++) begin
        need_word_q[need] <= '0;
      end
    end else begin
      window_q    <= view;
      check_q     <= check;
      need_on_q   <= need_on;
      need_word_q <= need_word;
    end
  end

  assign window_o = window_q;

  // CHECK
  logic [Needed-1:0] pilot_found;
  logic [Needed-1:0] data_found;

  always_comb begin
    pilot_found = '0;
    data_found  = '0;
    for (int need = 0; need < Needed; need++) begin
      for (int place = 0; place < WinWords; place++) begin
        if (window_q.pilot[place].valid && window_q.pilot[place].index == need_word_q[need]) begin
          pilot_found[need] = 1'b1;
        end
        if (window_q.data[place].valid && window_q.data[place].index == need_word_q[need]) begin
          data_found[need] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= check_q && (need_on_q & ~(pilot_found & data_found)) != '0;
    end
  end

  assign miss_o = miss_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(event_hit && held_hit))
  else $error("two events of one slot within two clocks");

  // The engine reads the window presented in this clock
  assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> (need_on_q & ~(pilot_found & data_found)) == '0)
  else $error("window of a running channel presented without a word its arms read");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
