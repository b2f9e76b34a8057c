// Running peak of the sweep, row statistics of the revisit and the verdict.
module svr_acq_peak
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter type search_t = acq_search_t,
    parameter type geom_t = acq_geom_t,
    parameter type tag_t = acq_tag_t,
    parameter type stats_t = acq_stats_t
) (
    input logic clk,
    input logic rst_n,

    input logic               clear_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input search_t            search_i,
    input geom_t              geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [LagW-1:0] side_i,

    input logic              val_valid_i,
    input logic              val_first_i,
    input logic              val_last_i,
    input logic [ValueW-1:0] val_i,
    input logic [  LagW-1:0] val_lag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input tag_t              val_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     best_valid_o,
    output logic        [ValueW-1:0] best_value_o,
    output logic        [  LagW-1:0] best_lag_o,
    output logic signed [ DoppW-1:0] best_dopp_o,
    output logic                     best_pass_o,

    output logic [ValueW-1:0] five_peak_o[5],

    input  logic         verdict_start_i,
    input  logic   [2:0] verdict_row_i,    // best of the five
    output logic         verdict_done_o,
    output stats_t       verdict_stats_o,
    output logic         ratio_pass_o,
    output logic         clean_o,
    output logic         idle_o      // no row value is still on its way into the sets
);

  localparam int unsigned FullStats = 5;  // set of the recomputed row

  // SWEEP PEAK
  // The first largest value in sweep order wins, so a later equal value
  // never replaces it.
  logic sweep_value;

  assign sweep_value = val_valid_i && val_tag_i.kind == FrameSweep && val_tag_i.last_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_o <= 1'b0;
      best_value_o <= '0;
      best_lag_o   <= '0;
      best_dopp_o  <= '0;
      best_pass_o  <= 1'b0;
    end else if (clear_i) begin
      best_valid_o <= 1'b0;
      best_value_o <= '0;
      best_lag_o   <= '0;
      best_dopp_o  <= '0;
      best_pass_o  <= 1'b0;
    end else if (sweep_value && (!best_valid_o || val_i > best_value_o)) begin
      best_valid_o <= 1'b1;
      best_value_o <= val_i;
      best_lag_o   <= val_lag_i;
      best_dopp_o  <= val_tag_i.dopp;
      best_pass_o  <= val_tag_i.pass;
    end
  end

  // ROW STATISTICS
  // Offsets are taken from the row's centre modulo one code period: the
  // peak's code phase for the recomputed row, and zero for the five rows
  // of the aligned block.
  logic [LagW-1:0] code_mask;
  logic [LagW-1:0] centre;
  logic [LagW-1:0] zone;
  logic            stats_value;

  assign code_mask = LagW'((1 << geom_i.code_log2) - 1);
  assign centre = (val_tag_i.kind == FrameRecompute) ? best_lag_o : '0;
  assign zone = (side_i << 1) + side_i;
  assign stats_value = val_valid_i && val_tag_i.last_block
      && val_tag_i.kind inside {FrameRecompute, FrameFive};

  logic              stat_valid_q;
  logic              stat_first_q;
  logic              stat_last_q;
  logic [ValueW-1:0] stat_value_q;
  logic [  LagW-1:0] offset_q;
  logic [       2:0] stat_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= 1'b0;
      stat_first_q <= 1'b0;
      stat_last_q  <= 1'b0;
      stat_set_q   <= '0;
    end else begin
      stat_valid_q <= stats_value;
      stat_first_q <= val_first_i;
      stat_last_q  <= val_last_i;
      stat_set_q   <= (val_tag_i.kind == FrameFive) ? val_tag_i.five : 3'(FullStats);
    end
  end

  always_ff @(posedge clk) begin
    stat_value_q <= val_i;
    offset_q     <= (val_lag_i - centre) & code_mask;
  end

  // Position flags, one clock after the offset
  logic              in_zone;
  logic              is_left;
  logic              is_right;
  logic              is_peak;
  logic              is_below;
  logic              is_above;
  logic   [LagW-1:0] mirror;

  assign mirror   = (code_mask - offset_q + 1'b1) & code_mask;
  assign in_zone  = offset_q <= zone || mirror <= zone;
  assign is_left  = mirror == side_i;
  assign is_right = offset_q == side_i;
  assign is_peak  = offset_q == '0;
  assign is_below = mirror == LagW'(1);
  assign is_above = offset_q == LagW'(1);

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [2:0]        set;
    logic              zone;
    logic              left;
    logic              right;
    logic              peak;
    logic              below;
    logic              above;
    logic [ValueW-1:0] value;
  } flagged_t;

  flagged_t flagged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_q <= '0;
    end else begin
      flagged_q <= '{
          valid: stat_valid_q,
          first: stat_first_q,
          last: stat_last_q,
          set: stat_set_q,
          zone: in_zone,
          left: is_left,
          right: is_right,
          peak: is_peak,
          below: is_below,
          above: is_above,
          value: stat_value_q
      };
    end
  end

  // Running statistics. The first value of a row loads every field, so
  // no clear sits in front of the adder and the compare.
  stats_t       running_q;
  stats_t       sets_q       [FullStats+1];
  logic         store_q;
  logic   [2:0] store_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= '0;
      store_q     <= 1'b0;
      store_set_q <= '0;
    end else begin
      store_q     <= flagged_q.valid && flagged_q.last;
      store_set_q <= flagged_q.set;
      if (flagged_q.valid) begin
        if (flagged_q.first) begin
          running_q.sum    <= SumW'(flagged_q.value);
          running_q.runner <= flagged_q.zone ? '0 : flagged_q.value;
          running_q.left   <= flagged_q.left ? flagged_q.value : '0;
          running_q.right  <= flagged_q.right ? flagged_q.value : '0;
          running_q.peak   <= flagged_q.peak ? flagged_q.value : '0;
          running_q.below  <= flagged_q.below ? flagged_q.value : '0;
          running_q.above  <= flagged_q.above ? flagged_q.value : '0;
        end else begin
          running_q.sum <= running_q.sum + SumW'(flagged_q.value);
          if (!flagged_q.zone && flagged_q.value > running_q.runner) begin
            running_q.runner <= flagged_q.value;
          end
          if (flagged_q.left) begin
            running_q.left <= flagged_q.value;
          end
          if (flagged_q.right) begin
            running_q.right <= flagged_q.value;
          end
          if (flagged_q.peak) begin
            running_q.peak <= flagged_q.value;
          end
          if (flagged_q.below) begin
            running_q.below <= flagged_q.value;
          end
          if (flagged_q.above) begin
            running_q.above <= flagged_q.value;
          end
        end
      end
    end
  end

  // The sets are not cleared for a new search, because a search writes
  // every set it reads before the read, and an abandoned search records
  // no statistics. A clear here put 1,100 loads on one net.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set <= FullStats; set++) begin
        sets_q[set] <= '0;
      end
    end else if (store_q) begin
      sets_q[store_set_q] <= running_q;
    end
  end

  assign idle_o = !(stat_valid_q || flagged_q.valid || store_q);

  for (genvar row = 0; row < 5; row++) begin : g_five
    assign five_peak_o[row] = sets_q[row].peak;
  end

  // VERDICT
  // ratio: 16 P >= ratio x U with P above zero, so an empty capture never
  // passes. clean: 256 max(left, right) < fraction x P. The chosen set is
  // decoded to one-hot first and selected a clock later, because the row
  // comes straight from the interpolator and the select is 183 bits wide.
  logic        [FullStats:0] pick_q;
  stats_t                    chosen_q;
  stats_t                    picked;
  logic        [        2:0] verdict_step_q;
  logic        [ ValueW-1:0] side_max;
  logic        [ ValueW+9:0] ratio_product;
  logic        [ ValueW+9:0] side_product;

  always_comb begin
    picked = '0;
    for (int set = 0; set <= FullStats; set++) begin
      picked |= pick_q[set] ? sets_q[set] : '0;
    end
  end

  assign side_max = (chosen_q.left > chosen_q.right) ? chosen_q.left : chosen_q.right;

  svr_mul #(
      .AW    (ValueW + 1),
      .BW    (9),
      .Signed(1'b0),
      .Slices(2)
  ) u_ratio (
      .clk(clk),
      .a_i({1'b0, chosen_q.runner}),
      .b_i({1'b0, search_i.ratio}),
      .p_o(ratio_product)
  );

  svr_mul #(
      .AW    (ValueW + 1),
      .BW    (9),
      .Signed(1'b0),
      .Slices(2)
  ) u_side (
      .clk(clk),
      .a_i({1'b0, chosen_q.peak}),
      .b_i({1'b0, search_i.fraction}),
      .p_o(side_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q         <= '0;
      verdict_step_q <= '0;
      verdict_done_o <= 1'b0;
      ratio_pass_o   <= 1'b0;
      clean_o        <= 1'b0;
    end else begin
      verdict_done_o <= 1'b0;
      if (verdict_start_i) begin
        pick_q <= '0;
        if (search_i.ncoh == NcohW'(1)) begin
          pick_q[verdict_row_i] <= 1'b1;
        end else begin
          pick_q[FullStats] <= 1'b1;
        end
        verdict_step_q <= 3'd1;
      end else if (verdict_step_q != '0) begin
        verdict_step_q <= verdict_step_q + 1'b1;
        if (verdict_step_q == 3'd4) begin
          verdict_step_q <= '0;
          verdict_done_o <= 1'b1;
          ratio_pass_o <= chosen_q.peak != '0 && (ValueW + 10)'({chosen_q.peak, 4'd0}) >= ratio_product;
          clean_o <= (ValueW + 10)'({side_max, 8'd0}) < side_product;
        end
      end
    end
  end

  // The chosen set follows the pick in every clock, so its 183 bits need no
  // load enable. The pick and the sets hold from the verdict to the record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q <= '0;
    end else begin
      chosen_q <= picked;
    end
  end

  assign verdict_stats_o = chosen_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FullStats:0] written_q;  // sets stored since the search was set up
  logic               judged_q;  // the verdict of this search has started

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      judged_q  <= 1'b0;
    end else if (clear_i) begin
      written_q <= '0;
      judged_q  <= 1'b0;
    end else begin
      if (store_q) begin
        written_q[store_set_q] <= 1'b1;
      end
      if (verdict_start_i) begin
        judged_q <= 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_value && val_tag_i.kind == FrameFive |-> val_tag_i.five < 3'd5)
  else $error("aligned row index out of range");
  assert property (@(posedge clk) disable iff (!rst_n) verdict_start_i |-> verdict_row_i < 3'd5)
  else $error("verdict row out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_start_i |-> &written_q[4:0] && (search_i.ncoh == NcohW'(1) || written_q[FullStats]))
  else $error("verdict reads a statistics set that this search has not stored");
  assert property (@(posedge clk) disable iff (!rst_n) judged_q |-> !store_q)
  else $error("statistics set stored after the verdict");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
