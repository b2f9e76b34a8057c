// Bump-jump counters on the very early and very late arms.
module svr_lock_bump
  import svr_pkg::*;
  import svr_lock_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input svr_lock_stage_t                 stage_i   [LockStages],
    input svr_lock_set_t                   settings_i[  LockSets],
    input logic                 [PowW-1:0] pow_ve_i,                // stage 5
    input logic                 [PowW-1:0] pow_p_i,
    input logic                 [PowW-1:0] pow_vl_i,
    input svr_lock_bump_state_t            state_i,                 // stage 9, as read

    output logic                 jumped_o,  // stage 10
    output logic                 early_o,   // the jump goes toward VE
    output svr_lock_bump_state_t state_o    // zero after a reseed
);

  // THRESHOLD
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                set4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  RatioW-1:0] ratio_q;
  logic          [ProductW-1:0] threshold;
  logic          [    PowW-1:0] pow_ve_q   [6:8];
  logic          [    PowW-1:0] pow_vl_q   [6:8];
  logic          [         8:6] ve_ahead_q;

  assign set4 = settings_i[stage_i[4].set];

  always_ff @(posedge clk) begin
    ratio_q <= set4.bump_ratio;
  end

  svr_lock_product u_threshold (
      .clk      (clk),
      .ratio_i  ('{ratio_q, ratio_q}),
      .value_i  (pow_p_i),
      .product_o(threshold)
  );

  always_ff @(posedge clk) begin
    pow_ve_q[6]   <= pow_ve_i;
    pow_vl_q[6]   <= pow_vl_i;
    ve_ahead_q[6] <= pow_ve_i >= pow_vl_i;
    for (int unsigned k = 7; k <= 8; k++) begin
      pow_ve_q[k]   <= pow_ve_q[k-1];
      pow_vl_q[k]   <= pow_vl_q[k-1];
      ve_ahead_q[k] <= ve_ahead_q[k-1];
    end
  end

  // HITS
  logic hit_ve_q;
  logic hit_vl_q;
  logic ve_ahead_q9;

  always_ff @(posedge clk) begin
    hit_ve_q    <= ProductW'({pow_ve_q[8], 4'd0}) > threshold;
    hit_vl_q    <= ProductW'({pow_vl_q[8], 4'd0}) > threshold;
    ve_ahead_q9 <= ve_ahead_q[8];
  end

  // COUNTERS
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                     set9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 [CountW-1:0] limit;
  logic                 [CountW-1:0] ve_counted;
  logic                 [CountW-1:0] vl_counted;
  logic                              jump_ve;
  logic                              jump_vl;
  svr_lock_bump_state_t              state_next;
  logic                              jumped_next;
  logic                              early_next;
  svr_lock_bump_state_t              state_q;
  logic                              jumped_q;
  logic                              early_q;

  function automatic logic [CountW-1:0] count_step(logic [CountW-1:0] count, logic hit,
                                                   logic [HoldW-1:0] down);
    if (hit) begin
      return (count == '1) ? count : count + 1'b1;
    end
    return (count > CountW'(down)) ? count - CountW'(down) : '0;
  endfunction

  assign set9       = settings_i[stage_i[9].set];
  assign limit      = (set9.bump_count == '0) ? CountW'(1) : set9.bump_count;
  assign ve_counted = count_step(state_i.ve, hit_ve_q, set9.bump_down);
  assign vl_counted = count_step(state_i.vl, hit_vl_q, set9.bump_down);
  assign jump_ve    = ve_counted >= limit;
  assign jump_vl    = vl_counted >= limit;

  always_comb begin
    state_next  = state_i;
    jumped_next = 1'b0;
    early_next  = 1'b0;
    if (!set9.bump_enable) begin
      state_next.ve   = '0;
      state_next.vl   = '0;
      state_next.hold = '0;
    end else if (state_i.hold != '0) begin
      state_next.ve   = '0;
      state_next.vl   = '0;
      state_next.hold = state_i.hold - 1'b1;
    end else if (jump_ve || jump_vl) begin
      jumped_next      = 1'b1;
      early_next       = jump_ve && (!jump_vl || ve_ahead_q9);
      state_next.ve    = '0;
      state_next.vl    = '0;
      state_next.hold  = set9.bump_hold;
      state_next.jumps = (state_i.jumps == '1) ? state_i.jumps : state_i.jumps + 1'b1;
    end else begin
      state_next.ve = ve_counted;
      state_next.vl = vl_counted;
    end
  end

  // A reseed writes zeros, a live dump its new counters
  always_ff @(posedge clk) begin
    state_q  <= stage_i[9].reseed ? '0 : state_next;
    jumped_q <= jumped_next;
    early_q  <= early_next;
  end

  assign jumped_o = jumped_q;
  assign early_o  = early_q;
  assign state_o  = state_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_i[10].valid && stage_i[10].live && jumped_q |-> state_q.ve == '0 && state_q.vl == '0)
  else $error("counters not cleared by a jump");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage_i[10].valid && stage_i[10].live && state_q.hold != '0 |-> state_q.ve == '0 &&
      state_q.vl == '0)
  else $error("counters moved during the hold-off");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
