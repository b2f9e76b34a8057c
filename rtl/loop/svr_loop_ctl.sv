// Per-channel loop control words and the newest generation of each channel, in RAM.
module svr_loop_ctl
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter  svr_cfg_t    Cfg      = SvrCfgDefault,
    parameter  type         reseed_t = svr_reseed_t,
    localparam int unsigned Channels = SlotsPerSample * Cfg.Engines,
    localparam int unsigned ChanW    = $clog2(Channels)
) (
    input logic clk,
    input logic rst_n,

    // READ, DATA ONE CLOCK LATER
    input  logic                        read_i,
    input  logic            [ChanW-1:0] read_channel_i,
    output svr_loop_state_t             state_o,
    output logic            [ GenW-1:0] gen_o,           // newest generation to arrive

    // WRITES
    input logic                        write_i,           // write-back of a dump
    input logic            [ChanW-1:0] write_channel_i,
    input svr_loop_state_t             write_state_i,
    input logic                        seed_i,            // reseed issued
    input logic            [ChanW-1:0] seed_channel_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the channel comes decoded on its own port
    input reseed_t                     seed_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        arrive_i,          // reseed taken into the queue
    input logic            [ChanW-1:0] arrive_channel_i,
    input logic            [ GenW-1:0] arrive_gen_i
);

  // RESEED WORD
  // A reseed clears the coherent block and the previous prompt, so the stored
  // sums and prompts of the channel are never read again and both banks can
  // restart at zero.
  logic                        seed_q;
  logic            [ChanW-1:0] seed_channel_q;
  svr_loop_state_t             seed_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= 1'b0;
    end else if (seed_i) begin
      seed_q <= 1'b1;
    end else if (!write_i) begin
      seed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_i) begin
      seed_channel_q            <= seed_channel_i;
      seed_state_q              <= '0;
      seed_state_q.ctl.gen      <= seed_data_i.gen;
      seed_state_q.ctl.hardware <= seed_data_i.hardware;
      seed_state_q.ctl.stopped  <= seed_data_i.stop;
      seed_state_q.ctl.coef_set <= seed_data_i.coef_set;
      seed_state_q.ctl.lock_set <= seed_data_i.lock_set;
      seed_state_q.ctl.fresh    <= 1'b1;
    end
  end

  // WRITE PORT
  // The write-back goes first, and a reseed that meets it waits one clock.
  // A reseed and a write-back of the same channel never meet here, because a
  // write-back is dropped once a reseed of its channel has been issued.
  logic                        ram_write;
  logic            [ChanW-1:0] ram_channel;
  svr_loop_state_t             ram_state;
  svr_loop_state_t             state_ram;

  assign ram_write   = write_i || seed_q;
  assign ram_channel = write_i ? write_channel_i : seed_channel_q;
  assign ram_state   = write_i ? write_state_i : seed_state_q;

  svr_ram_2p #(
      .Depth   (Channels),
      .Width   ($bits(svr_loop_state_t)),
      .MaskGran($bits(svr_loop_state_t))
  ) u_state_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (ram_write),
      .waddr_i(ram_channel),
      .wmask_i('1),
      .wdata_i(ram_state),
      .re_i   (read_i),
      .raddr_i(read_channel_i),
      .rdata_o(state_ram)
  );

  // NEWEST GENERATION
  logic [GenW-1:0] gen_ram;

  svr_ram_2p #(
      .Depth   (Channels),
      .Width   (GenW),
      .MaskGran(GenW)
  ) u_gen_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (arrive_i),
      .waddr_i(arrive_channel_i),
      .wmask_i('1),
      .wdata_i(arrive_gen_i),
      .re_i   (read_i),
      .raddr_i(read_channel_i),
      .rdata_o(gen_ram)
  );

  // RESET VALUES
  // A word not yet written since reset reads as the reset state, which is a
  // fresh channel in software mode at generation 0.
  logic [Channels-1:0] state_known_q;
  logic [Channels-1:0] gen_known_q;
  logic                state_known_rd_q;
  logic                gen_known_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_known_q    <= '0;
      gen_known_q      <= '0;
      state_known_rd_q <= 1'b0;
      gen_known_rd_q   <= 1'b0;
    end else begin
      if (ram_write) begin
        state_known_q[ram_channel] <= 1'b1;
      end
      if (arrive_i) begin
        gen_known_q[arrive_channel_i] <= 1'b1;
      end
      if (read_i) begin
        state_known_rd_q <= state_known_q[read_channel_i];
        gen_known_rd_q   <= gen_known_q[read_channel_i];
      end
    end
  end

  always_comb begin
    state_o = state_ram;
    if (!state_known_rd_q) begin
      state_o           = '0;
      state_o.ctl.fresh = 1'b1;
    end
  end

  assign gen_o = gen_known_rd_q ? gen_ram : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_seed_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) seed_q && write_i |=> !write_i)
  else $error("reseed word held behind two write-backs");

  a_seed_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) seed_i |-> !seed_q || !write_i)
  else $error("reseed issued while an earlier one still waits");

  a_seed_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_q && write_i |-> seed_channel_q != write_channel_i)
  else $error("reseed and write-back of one channel met at the state RAM");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
