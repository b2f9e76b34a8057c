// Scheduler and pipeline of the single code SRAM port.
module svr_code_fetch
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter int unsigned Channels = 48,
    parameter int unsigned Patience = 16   // clocks a low-priority user waits before it wins
) (
    input logic clk,
    input logic rst_n,

    input  logic           [    Channels-1:0] req_pend_i,
    input  logic           [    Channels-1:0] req_fill_i,
    output logic           [    Channels-1:0] grant_o,
    input  logic           [    Channels-1:0] take_i,
    input  logic           [CodeMemAddrW-1:0] addr_i        [Channels],
    input  svr_code_dest_t                    dest_i        [Channels],
    output svr_code_fill_t                    fill_o,
    output logic           [    ChannelW-1:0] fill_channel_o,

    input  logic                    rep_req_i,
    input  logic [CodeMemAddrW-1:0] rep_addr_i,
    output logic                    rep_gnt_o,
    output logic                    rep_rsp_valid_o,
    output logic [   CodeWordW-1:0] rep_rsp_data_o,

    input  logic                    host_req_i,
    input  logic                    host_write_i,
    input  logic [CodeMemAddrW-1:0] host_addr_i,
    input  logic [    RegDataW-1:0] host_wdata_i,
    input  logic [  RegDataW/8-1:0] host_strb_i,
    output logic                    host_done_o,
    output logic [    RegDataW-1:0] host_rdata_o
);

  localparam int unsigned WaitW = $clog2(Patience + 1);

  typedef enum logic [1:0] {
    UserNone,
    UserChannel,
    UserReplica,
    UserHost
  } user_e;

  typedef enum logic [2:0] {
    HostIdle,
    HostRead,   // read, or the read half of a partial write
    HostMerge,
    HostWrite,
    HostDone
  } host_state_e;

  // HOST SEQUENCE
  // The SRAM has whole-word writes only, so a partial write reads the word
  // first and writes the merged value back.
  host_state_e                       host_state_q;
  logic                              host_want;
  logic                              host_want_write;
  logic           [    RegDataW-1:0] host_merged_q;
  logic           [       WaitW-1:0] host_wait_q;
  logic           [       WaitW-1:0] rep_wait_q;

  // F0: ARBITRATION
  logic           [    Channels-1:0] busy_mask;
  logic           [    Channels-1:0] pend_req;
  logic           [    Channels-1:0] fill_req;
  logic           [    Channels-1:0] pend_grant;
  logic           [    Channels-1:0] fill_grant;
  user_e                             pick;
  logic                              pick_pend;

  // F1: TAKE
  user_e                             f1_user_q;
  logic           [    Channels-1:0] f1_grant_q;
  logic                              f1_write_q;
  logic           [CodeMemAddrW-1:0] f1_addr_q;
  logic                              f1_take;
  logic           [CodeMemAddrW-1:0] f1_chan_addr;
  svr_code_dest_t                    f1_chan_dest;
  logic           [    ChannelW-1:0] f1_channel;

  // F2: SRAM ACCESS
  logic                              ram_req_q;
  logic                              ram_write_q;
  user_e                             ram_user_q;
  logic           [CodeMemAddrW-1:0] ram_addr_q;
  svr_code_dest_t                    ram_dest_q;
  logic           [    ChannelW-1:0] ram_channel_q;
  logic           [   CodeWordW-1:0] ram_rdata;

  // F3: READ DATA
  logic                              f3_valid_q;
  user_e                             f3_user_q;
  svr_code_dest_t                    f3_dest_q;
  logic           [    ChannelW-1:0] f3_channel_q;

  svr_code_fill_t                    fill_q;
  logic           [    ChannelW-1:0] fill_channel_q;
  logic                              rep_rsp_valid_q;
  logic           [    RegDataW-1:0] host_rdata_q;

  assign host_want       = host_state_q == HostRead || host_state_q == HostWrite;
  assign host_want_write = host_state_q == HostWrite;

  // A channel granted in the previous clock has not yet counted its word,
  // so it sits out one round.
  assign busy_mask       = (f1_user_q == UserChannel) ? f1_grant_q : '0;
  assign pend_req        = req_pend_i & ~busy_mask;
  assign fill_req        = req_fill_i & ~busy_mask;

  always_comb begin
    pick = UserNone;
    if (host_want && host_wait_q == WaitW'(Patience)) begin
      pick = UserHost;
    end else if (rep_req_i && rep_wait_q == WaitW'(Patience)) begin
      pick = UserReplica;
    end else if (|pend_req || |fill_req) begin
      pick = UserChannel;
    end else if (rep_req_i) begin
      pick = UserReplica;
    end else if (host_want) begin
      pick = UserHost;
    end
  end

  assign pick_pend = |pend_req;

  svr_rr_arb #(
      .N(Channels)
  ) u_pend_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (pend_req),
      .accept_i(pick == UserChannel && pick_pend),
      .grant_o (pend_grant)
  );

  svr_rr_arb #(
      .N(Channels)
  ) u_fill_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (fill_req),
      .accept_i(pick == UserChannel && !pick_pend),
      .grant_o (fill_grant)
  );

  assign rep_gnt_o = pick == UserReplica;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q <= '0;
      rep_wait_q  <= '0;
      f1_user_q   <= UserNone;
      f1_grant_q  <= '0;
      f1_write_q  <= 1'b0;
      f1_addr_q   <= '0;
    end else begin
      if (!host_want || pick == UserHost) begin
        host_wait_q <= '0;
      end else if (host_wait_q != WaitW'(Patience)) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
      if (!rep_req_i || pick == UserReplica) begin
        rep_wait_q <= '0;
      end else if (rep_wait_q != WaitW'(Patience)) begin
        rep_wait_q <= rep_wait_q + 1'b1;
      end

      f1_user_q  <= pick;
      f1_grant_q <= pick_pend ? pend_grant : fill_grant;
      f1_write_q <= pick == UserHost && host_want_write;
      f1_addr_q  <= (pick == UserHost) ? host_addr_i : rep_addr_i;
    end
  end

  // F1
  assign grant_o = (f1_user_q == UserChannel) ? f1_grant_q : '0;

  always_comb begin
    f1_take      = 1'b0;
    f1_chan_addr = '0;
    f1_chan_dest = '0;
    f1_channel   = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (f1_grant_q[channel]) begin
        f1_take      = f1_take | take_i[channel];
        f1_chan_addr = f1_chan_addr | addr_i[channel];
        f1_chan_dest = f1_chan_dest | dest_i[channel];
        f1_channel   = f1_channel | ChannelW'(channel);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req_q     <= 1'b0;
      ram_write_q   <= 1'b0;
      ram_user_q    <= UserNone;
      ram_addr_q    <= '0;
      ram_dest_q    <= '0;
      ram_channel_q <= '0;
    end else begin
      ram_req_q     <= (f1_user_q == UserChannel) ? f1_take : f1_user_q != UserNone;
      ram_write_q   <= f1_write_q;
      ram_user_q    <= f1_user_q;
      ram_addr_q    <= (f1_user_q == UserChannel) ? f1_chan_addr : f1_addr_q;
      ram_dest_q    <= f1_chan_dest;
      ram_channel_q <= f1_channel;
    end
  end

  svr_ram_1p #(
      .Depth   (CodeMemWords),
      .Width   (CodeWordW),
      .MaskGran(CodeWordW)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (ram_req_q),
      .we_i   (ram_write_q),
      .addr_i (ram_addr_q),
      .wmask_i('1),
      .wdata_i(host_merged_q),
      .rdata_o(ram_rdata)
  );

  // F3 AND OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_valid_q      <= 1'b0;
      f3_user_q       <= UserNone;
      f3_dest_q       <= '0;
      f3_channel_q    <= '0;
      fill_q          <= '0;
      fill_channel_q  <= '0;
      rep_rsp_valid_q <= 1'b0;
    end else begin
      f3_valid_q      <= ram_req_q && !ram_write_q;
      f3_user_q       <= ram_user_q;
      f3_dest_q       <= ram_dest_q;
      f3_channel_q    <= ram_channel_q;

      fill_q.valid    <= f3_valid_q && f3_user_q == UserChannel;
      fill_q.dest     <= f3_dest_q;
      fill_q.chips    <= ram_rdata;
      fill_channel_q  <= f3_channel_q;
      rep_rsp_valid_q <= f3_valid_q && f3_user_q == UserReplica;
    end
  end

  assign fill_o          = fill_q;
  assign fill_channel_o  = fill_channel_q;
  assign rep_rsp_valid_o = rep_rsp_valid_q;
  assign rep_rsp_data_o  = fill_q.chips;
  assign host_done_o     = host_state_q == HostDone;
  assign host_rdata_o    = host_rdata_q;

  // HOST STATE
  logic [RegDataW-1:0] strobe_mask;

  always_comb begin
    for (int byte_index = 0; byte_index < RegDataW / 8; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{host_strb_i[byte_index]}};
    end
  end

  // A write counts as done once it holds the port, because every later
  // access of the host is granted behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q  <= HostIdle;
      host_merged_q <= '0;
      host_rdata_q  <= '0;
    end else begin
      unique case (host_state_q)
        HostIdle: begin
          if (host_req_i) begin
            host_merged_q <= host_wdata_i;
            host_state_q  <= (host_write_i && &host_strb_i) ? HostWrite : HostRead;
          end
        end
        HostRead: begin
          if (pick == UserHost) begin
            host_state_q <= HostMerge;
          end
        end
        HostMerge: begin
          if (f3_valid_q && f3_user_q == UserHost) begin
            host_rdata_q  <= ram_rdata;
            host_merged_q <= (host_wdata_i & strobe_mask) | (ram_rdata & ~strobe_mask);
            host_state_q  <= host_write_i ? HostWrite : HostDone;
          end
        end
        HostWrite: begin
          if (pick == UserHost) begin
            host_state_q <= HostDone;
          end
        end
        default: host_state_q <= HostIdle;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(f1_grant_q))
  else $error("two channels granted the SRAM port");

  assert property (@(posedge clk) disable iff (!rst_n)
      host_want && host_wait_q == WaitW'(Patience) |-> pick == UserHost)
  else $error("host access to the code SRAM passed over after its wait");

  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_i && rep_wait_q == WaitW'(Patience) && !host_want |-> pick == UserReplica)
  else $error("replica read of the code SRAM passed over after its wait");

  assert property (@(posedge clk) disable iff (!rst_n) host_done_o |-> host_req_i)
  else $error("host access completed with no request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
