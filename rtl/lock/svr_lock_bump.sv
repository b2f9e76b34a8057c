// Bump-jump counters on the very early and very late arms.
module svr_lock_bump
  import svr_pkg::*;
  import svr_lock_pkg::*;
#(
    parameter int unsigned Channels = 48
) (
    input logic clk,
    input logic rst_n,

    input svr_lock_stage_t            stage_i   [LockStages],
    input svr_lock_set_t              settings_i[  LockSets],
    input logic            [PowW-1:0] pow_ve_i,                // stage 5
    input logic            [PowW-1:0] pow_p_i,
    input logic            [PowW-1:0] pow_vl_i,

    output logic                 jumped_o,  // stage 9
    output logic                 early_o,   // the jump goes toward VE
    output svr_lock_bump_state_t state_o
);

  localparam int unsigned ChanAddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned ProductW = RatioW + PowW;

  // THRESHOLD
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                set4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  RatioW-1:0] ratio_q;
  logic          [ProductW-1:0] threshold;
  logic          [    PowW-1:0] pow_ve_q6;
  logic          [    PowW-1:0] pow_ve_q7;
  logic          [    PowW-1:0] pow_vl_q6;
  logic          [    PowW-1:0] pow_vl_q7;
  logic                         ve_ahead_q6;
  logic                         ve_ahead_q7;

  assign set4 = settings_i[stage_i[4].set];

  always_ff @(posedge clk) begin
    ratio_q <= set4.bump_ratio;
  end

  svr_lock_mult #(
      .AW(RatioW),
      .BW(PowW)
  ) u_threshold (
      .clk(clk),
      .a_i(ratio_q),
      .b_i(pow_p_i),
      .p_o(threshold)
  );

  always_ff @(posedge clk) begin
    pow_ve_q6   <= pow_ve_i;
    pow_ve_q7   <= pow_ve_q6;
    pow_vl_q6   <= pow_vl_i;
    pow_vl_q7   <= pow_vl_q6;
    ve_ahead_q6 <= pow_ve_i >= pow_vl_i;
    ve_ahead_q7 <= ve_ahead_q6;
  end

  // HITS
  logic hit_ve_q;
  logic hit_vl_q;
  logic ve_ahead_q8;

  always_ff @(posedge clk) begin
    hit_ve_q    <= ProductW'({pow_ve_q7, 4'd0}) > threshold;
    hit_vl_q    <= ProductW'({pow_vl_q7, 4'd0}) > threshold;
    ve_ahead_q8 <= ve_ahead_q7;
  end

  // STATE RAM
  // Read at stage 7 and written at stage 9.
  svr_lock_bump_state_t ram_rdata;
  svr_lock_bump_state_t state_q;
  logic                 ram_we;

  assign ram_we = stage_i[9].valid && (stage_i[9].live || stage_i[9].reseed);

  svr_ram_2p #(
      .Depth(Channels),
      .Width($bits(svr_lock_bump_state_t))
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (ram_we),
      .waddr_i(ChanAddrW'(stage_i[9].channel)),
      .wmask_i('1),
      .wdata_i(stage_i[9].reseed ? '0 : state_q),
      .re_i   (stage_i[7].valid && stage_i[7].live),
      .raddr_i(ChanAddrW'(stage_i[7].channel)),
      .rdata_o(ram_rdata)
  );

  // COUNTERS
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                     set8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 [CountW-1:0] limit;
  logic                 [CountW-1:0] ve_counted;
  logic                 [CountW-1:0] vl_counted;
  logic                              jump_ve;
  logic                              jump_vl;
  svr_lock_bump_state_t              state_next;
  logic                              jumped_next;
  logic                              early_next;
  logic                              jumped_q;
  logic                              early_q;

  function automatic logic [CountW-1:0] count_step(logic [CountW-1:0] count, logic hit,
                                                   logic [HoldW-1:0] down);
    if (hit) begin
      return (count == '1) ? count : count + 1'b1;
    end
    return (count > CountW'(down)) ? count - CountW'(down) : '0;
  endfunction

  assign set8       = settings_i[stage_i[8].set];
  assign limit      = (set8.bump_count == '0) ? CountW'(1) : set8.bump_count;
  assign ve_counted = count_step(ram_rdata.ve, hit_ve_q, set8.bump_down);
  assign vl_counted = count_step(ram_rdata.vl, hit_vl_q, set8.bump_down);
  assign jump_ve    = ve_counted >= limit;
  assign jump_vl    = vl_counted >= limit;

  always_comb begin
    state_next  = ram_rdata;
    jumped_next = 1'b0;
    early_next  = 1'b0;
    if (!set8.bump_enable) begin
      state_next.ve   = '0;
      state_next.vl   = '0;
      state_next.hold = '0;
    end else if (ram_rdata.hold != '0) begin
      state_next.ve   = '0;
      state_next.vl   = '0;
      state_next.hold = ram_rdata.hold - 1'b1;
    end else if (jump_ve || jump_vl) begin
      jumped_next      = 1'b1;
      early_next       = jump_ve && (!jump_vl || ve_ahead_q8);
      state_next.ve    = '0;
      state_next.vl    = '0;
      state_next.hold  = set8.bump_hold;
      state_next.jumps = (ram_rdata.jumps == '1) ? ram_rdata.jumps : ram_rdata.jumps + 1'b1;
    end else begin
      state_next.ve = ve_counted;
      state_next.vl = vl_counted;
    end
  end

  always_ff @(posedge clk) begin
    state_q  <= state_next;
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
      stage_i[9].valid && stage_i[9].live && jumped_q |-> state_q.ve == '0 && state_q.vl == '0)
  else $error("counters not cleared by a jump");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage_i[9].valid && stage_i[9].live && state_q.hold != '0 |-> state_q.ve == '0 &&
      state_q.vl == '0)
  else $error("counters moved during the hold-off");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
