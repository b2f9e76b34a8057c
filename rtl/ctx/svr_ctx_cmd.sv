// Channel command ordering to the code unit and the engines, with the loop slew merge.
module svr_ctx_cmd #(
    parameter type chcmd_t = svr_pkg::svr_chcmd_t,
    parameter type slew_req_t = svr_pkg::svr_slew_req_t,
    parameter int unsigned Channels = svr_pkg::MaxChannels,
    parameter int unsigned SlewDepth = 4,
    localparam int unsigned GenW = svr_pkg::GenW,
    localparam int unsigned DataW = svr_pkg::RegDataW
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               alive_i,
    input  logic                               ctl_valid_i,
    output logic                               ctl_ready_o,
    input  chcmd_t                             ctl_cmd_i,
    input  logic                               ctl_coming_i,  // a start or stop is near
    input  logic                               slew_valid_i,
    output logic                               slew_ready_o,
    input  slew_req_t                          slew_i,
    input  logic      [Channels-1:0][GenW-1:0] gen_i,
    output logic                               corr_cmd_valid_o,
    input  logic                               corr_cmd_ready_i,
    output chcmd_t                             corr_cmd_o,
    output logic                               code_cmd_valid_o,
    input  logic                               code_cmd_ready_i,
    output chcmd_t                             code_cmd_o,
    output logic      [   DataW-1:0]           drops_o
);

  import svr_pkg::*;

  localparam int unsigned ChanIndexW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned LevelW = $clog2(SlewDepth + 1);

  logic                   fifo_in_ready;
  logic      [LevelW-1:0] fifo_level;
  logic                   fifo_push;
  logic                   fifo_valid;
  logic                   fifo_pop;
  slew_req_t              fifo_head;
  logic                   head_stale;
  logic                   drop_head;

  logic                   ctl_code_first;
  logic                   ctl_engine_first;
  logic                   code_done_q;
  logic                   code_clear;
  logic                   engine_sent_q;  // the start or stop is in the engine output
  logic                   engine_taken_q;  // and the engine has taken it
  logic                   code_take;
  logic                   corr_free;
  logic                   ctl_loadable;
  logic                   load_ctl;
  logic                   load_slew;
  logic                   corr_valid_q;
  chcmd_t                 corr_cmd_q;
  logic      [ DataW-1:0] drops_q;
  logic                   new_drop_q;

  // LOOP SLEWS
  // Every slew enters the queue, and one whose generation is not the
  // channel's current one is dropped and counted at the head. The check is
  // not made on entry, where the generation select would sit behind the
  // input port and in front of the queue's write enable. The ready follows
  // the fill level alone, so it never waits on the engine's ready.
  assign slew_ready_o = alive_i && fifo_level < LevelW'(SlewDepth);
  assign fifo_push    = slew_valid_i && slew_ready_o;

  svr_fifo #(
      .data_t     (slew_req_t),
      .Depth      (SlewDepth),
      .FallThrough(1'b0)
  ) u_slew_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (slew_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .level_o    (fifo_level)
  );

  assign head_stale = fifo_head.gen != gen_i[ChanIndexW'(fifo_head.channel)];

  // CODE UNIT ORDER
  // An arm goes to svr_code first, so the code unit holds the pending code
  // before the engine can commit it. Starts and stops go to the engine
  // first and to svr_code once the engine has taken them. svr_code replaces
  // the pending code and releases the windows as soon as it takes either,
  // while until its slot clock the engine may still commit an armed code,
  // load an earlier start or correlate.
  assign ctl_code_first = ctl_cmd_i.op == CmdArm;
  assign ctl_engine_first = ctl_cmd_i.op inside {CmdStart, CmdStop};
  assign code_cmd_valid_o = ctl_valid_i &&
      (ctl_code_first ? !code_done_q : ctl_engine_first && engine_taken_q);
  assign code_cmd_o = ctl_cmd_i;
  assign code_take = code_cmd_valid_o && code_cmd_ready_i;
  assign code_clear = ctl_code_first ? code_done_q : !(ctl_engine_first && engine_sent_q);

  // ENGINE OUTPUT
  // A host command ready to load goes ahead of loop slews, and no slew is
  // loaded while a start or stop is near. The output holds one command until
  // the engine takes it in the channel's slot.
  assign corr_free = !corr_valid_q || corr_cmd_ready_i;
  assign ctl_loadable = ctl_valid_i && code_clear;
  assign load_ctl = corr_free && ctl_loadable;
  assign load_slew = corr_free && !ctl_loadable && !ctl_coming_i && fifo_valid && !head_stale;
  assign drop_head = !load_ctl && fifo_valid && head_stale;
  assign fifo_pop = load_slew || drop_head;
  assign ctl_ready_o = ctl_engine_first ? code_take : load_ctl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_done_q    <= 1'b0;
      engine_sent_q  <= 1'b0;
      engine_taken_q <= 1'b0;
      corr_valid_q <= 1'b0;
      corr_cmd_q   <= '0;
      drops_q      <= '0;
      new_drop_q   <= 1'b0;
    end else begin
      if (load_ctl) begin
        code_done_q <= 1'b0;
      end else if (code_take && ctl_code_first) begin
        code_done_q <= 1'b1;
      end

      // Nothing else enters the engine output while the command waits there
      if (ctl_ready_o) begin
        engine_sent_q  <= 1'b0;
        engine_taken_q <= 1'b0;
      end else begin
        if (load_ctl && ctl_engine_first) begin
          engine_sent_q <= 1'b1;
        end
        if (engine_sent_q && corr_valid_q && corr_cmd_ready_i) begin
          engine_taken_q <= 1'b1;
        end
      end

      if (load_ctl) begin
        corr_valid_q <= 1'b1;
        corr_cmd_q   <= ctl_cmd_i;
      end else if (load_slew) begin
        corr_valid_q       <= 1'b1;
        corr_cmd_q         <= '0;
        corr_cmd_q.op      <= CmdSlew;
        corr_cmd_q.channel <= fifo_head.channel;
        corr_cmd_q.gen     <= fifo_head.gen;
        corr_cmd_q.slew    <= fifo_head.slew;
      end else if (corr_cmd_ready_i) begin
        corr_valid_q <= 1'b0;
      end

      // The count runs a clock behind the drops, off the compare path
      new_drop_q <= drop_head;
      drops_q    <= drops_q + DataW'(new_drop_q);
    end
  end

  assign corr_cmd_valid_o = corr_valid_q;
  assign corr_cmd_o       = corr_cmd_q;
  assign drops_o          = drops_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_cmd_valid_o && !corr_cmd_ready_i |=> corr_cmd_valid_o && $stable(
      corr_cmd_o
  ))
  else $error("engine command changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      code_cmd_valid_o && !code_cmd_ready_i |=> code_cmd_valid_o && $stable(
      code_cmd_o
  ))
  else $error("code command changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      slew_valid_i && !slew_ready_o |=> slew_valid_i && $stable(
      slew_i
  ))
  else $error("loop slew withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid_i && !ctl_ready_o |=> ctl_valid_i && $stable(
      ctl_cmd_i
  ))
  else $error("host command withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("loop slew pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) load_ctl && ctl_code_first |-> code_done_q)
  else $error("engine command ahead of the code unit");

  assert property (@(posedge clk) disable iff (!rst_n)
      code_take && ctl_engine_first |-> engine_taken_q)
  else $error("start or stop reached the code unit before the engine took it");

  assert property (@(posedge clk) disable iff (!rst_n)
      slew_valid_i |-> 32'(slew_i.channel) < Channels)
  else $error("loop slew for a channel the build lacks");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
