// Scheduler and pipeline of the single code SRAM port.
module svr_code_fetch
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter int unsigned Engines = 16,
    parameter int unsigned Patience = 16,  // clocks a low-priority user waits before it wins
    localparam int unsigned Channels = SlotsPerSample * Engines
) (
    input logic clk,
    input logic rst_n,

    input  logic           [    Channels-1:0] req_pend_i,
    input  logic           [    Channels-1:0] req_fill_i,
    output logic           [    Channels-1:0] grant_o,
    input  logic           [CodeMemAddrW-1:0] addr_i    [Channels],
    input  svr_code_dest_t                    dest_i    [Channels],
    output svr_code_fill_t                    fill_o    [ Engines],
    output svr_code_sel_t                     fill_sel_o[Channels],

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
    HostMix,
    HostWrite,
    HostDone
  } host_state_e;

  typedef struct packed {
    logic                      pend;
    logic [CodeMemAddrW-1:0]   addr;
    svr_code_dest_t            dest;
    logic [SlotsPerSample-1:0] slot;  // one-hot
  } engine_req_t;

  // HOST SEQUENCE
  // The SRAM has whole-word writes only, so a partial write reads the word
  // first and writes the merged value back.
  host_state_e                host_state_q;
  logic                       host_want;
  logic                       host_want_write;
  logic        [RegDataW-1:0] host_merged_q;
  logic        [   WaitW-1:0] host_wait_q;
  logic        [   WaitW-1:0] rep_wait_q;

  assign host_want       = host_state_q == HostRead || host_state_q == HostWrite;
  assign host_want_write = host_state_q == HostWrite;

  // ENGINE REQUEST REGISTERS
  // Each engine picks one of the registered word requests of its three
  // channels into a register of its own, prefetches first. The grant only
  // empties the channel's register, which counted the word when it was
  // filled. A register is refilled only once it is empty, so an engine sends
  // at most one word every two clocks, against a worst-case demand of one
  // word in 256 clocks per stream.
  logic        [Engines-1:0] eng_valid_q;
  engine_req_t               eng_req_q                                       [Engines];
  logic        [Engines-1:0] eng_taken;  // granted at the port in this clock

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    localparam int unsigned First = SlotsPerSample * engine;

    logic        [SlotsPerSample-1:0] pend_req;
    logic        [SlotsPerSample-1:0] fill_req;
    logic        [SlotsPerSample-1:0] class_req;
    logic        [SlotsPerSample-1:0] local_grant;
    logic                             capture;
    engine_req_t                      picked;

    assign pend_req  = req_pend_i[First+:SlotsPerSample];
    assign fill_req  = req_fill_i[First+:SlotsPerSample];
    assign class_req = (|pend_req) ? pend_req : fill_req;
    assign capture   = !eng_valid_q[engine] && |class_req;

    svr_rr_arb #(
        .N(SlotsPerSample)
    ) u_local_arb (
        .clk     (clk),
        .rst_n   (rst_n),
        .req_i   (class_req),
        .accept_i(capture),
        .grant_o (local_grant)
    );

    always_comb begin
      picked      = '0;
      picked.pend = |pend_req;
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        if (local_grant[slot]) begin
          picked.addr = addr_i[First+slot];
          picked.dest = dest_i[First+slot];
          picked.slot[slot] = 1'b1;
        end
      end
    end

    assign grant_o[First+:SlotsPerSample] = capture ? local_grant : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eng_valid_q[engine] <= 1'b0;
        eng_req_q[engine]   <= '0;
      end else if (capture) begin
        eng_valid_q[engine] <= 1'b1;
        eng_req_q[engine]   <= picked;
      end else if (eng_taken[engine]) begin
        eng_valid_q[engine] <= 1'b0;
      end
    end
  end

  // PORT ARBITRATION
  // Between engine registers, prefetches before refills, round-robin within
  // each class. A host access or replica read that has waited its patience
  // goes first.
  logic        [Engines-1:0] pend_valid;
  logic        [Engines-1:0] fill_valid;
  logic        [Engines-1:0] pend_grant;
  logic        [Engines-1:0] fill_grant;
  logic        [Engines-1:0] engine_grant;
  user_e                     pick;
  logic                      pick_pend;
  engine_req_t               granted_req;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      pend_valid[engine] = eng_valid_q[engine] && eng_req_q[engine].pend;
      fill_valid[engine] = eng_valid_q[engine] && !eng_req_q[engine].pend;
    end
  end

  always_comb begin
    pick = UserNone;
    if (host_want && host_wait_q == WaitW'(Patience)) begin
      pick = UserHost;
    end else if (rep_req_i && rep_wait_q == WaitW'(Patience)) begin
      pick = UserReplica;
    end else if (|eng_valid_q) begin
      pick = UserChannel;
    end else if (rep_req_i) begin
      pick = UserReplica;
    end else if (host_want) begin
      pick = UserHost;
    end
  end

  assign pick_pend = |pend_valid;

  svr_rr_arb #(
      .N(Engines)
  ) u_pend_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (pend_valid),
      .accept_i(pick == UserChannel && pick_pend),
      .grant_o (pend_grant)
  );

  svr_rr_arb #(
      .N(Engines)
  ) u_fill_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (fill_valid),
      .accept_i(pick == UserChannel && !pick_pend),
      .grant_o (fill_grant)
  );

  assign engine_grant = pick_pend ? pend_grant : fill_grant;
  assign eng_taken    = (pick == UserChannel) ? engine_grant : '0;
  assign rep_gnt_o    = pick == UserReplica;

  always_comb begin
    granted_req = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      if (engine_grant[engine]) begin
        granted_req = granted_req | eng_req_q[engine];
      end
    end
  end

  // SRAM ACCESS
  // The destination travels with the read as an engine and a slot, both
  // one-hot, so the channel select at the output needs no decode.
  logic                                ram_req_q;
  logic                                ram_write_q;
  user_e                               ram_user_q;
  logic           [  CodeMemAddrW-1:0] ram_addr_q;
  svr_code_dest_t                      ram_dest_q;
  logic           [       Engines-1:0] ram_engine_q;
  logic           [SlotsPerSample-1:0] ram_slot_q;
  logic           [     CodeWordW-1:0] ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q  <= '0;
      rep_wait_q   <= '0;
      ram_req_q    <= 1'b0;
      ram_write_q  <= 1'b0;
      ram_user_q   <= UserNone;
      ram_addr_q   <= '0;
      ram_dest_q   <= '0;
      ram_engine_q <= '0;
      ram_slot_q   <= '0;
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

      ram_req_q    <= pick != UserNone;
      ram_write_q  <= pick == UserHost && host_want_write;
      ram_user_q   <= pick;
      ram_dest_q   <= granted_req.dest;
      ram_engine_q <= eng_taken;
      ram_slot_q   <= (pick == UserChannel) ? granted_req.slot : '0;
      unique case (pick)
        UserHost:    ram_addr_q <= host_addr_i;
        UserReplica: ram_addr_q <= rep_addr_i;
        default:     ram_addr_q <= granted_req.addr;
      endcase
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

  // READ DATA AND OUTPUT
  // Every engine has its own copy of the fetched word, and every channel a
  // registered one-hot select of the words it writes. The decode is done
  // one clock ahead, because a shared fill register fanned out to the ring
  // words of all channels.
  logic                                f3_valid_q;
  user_e                               f3_user_q;
  logic           [  CodeWordIdxW-1:0] f3_index_q;
  logic           [               1:0] f3_epoch_q;
  svr_code_sel_t                       f3_sel_q;
  logic           [       Engines-1:0] f3_engine_q;
  logic           [SlotsPerSample-1:0] f3_slot_q;
  svr_code_fill_t                      fill_q                      [ Engines];
  svr_code_sel_t                       fill_sel_q                  [Channels];
  logic           [     CodeWordW-1:0] read_q;  // replica and host
  logic                                rep_rsp_valid_q;
  logic           [      RegDataW-1:0] host_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_valid_q      <= 1'b0;
      f3_user_q       <= UserNone;
      f3_index_q      <= '0;
      f3_epoch_q      <= '0;
      f3_sel_q        <= '0;
      f3_engine_q     <= '0;
      f3_slot_q       <= '0;
      rep_rsp_valid_q <= 1'b0;
      for (int channel = 0; channel < Channels; channel++) begin
        fill_sel_q[channel] <= '0;
      end
    end else begin
      f3_valid_q      <= ram_req_q && !ram_write_q;
      f3_user_q       <= ram_user_q;
      f3_index_q      <= ram_dest_q.index;
      f3_epoch_q      <= ram_dest_q.epoch;
      f3_sel_q        <= dest_sel(ram_dest_q);
      f3_engine_q     <= ram_engine_q;
      f3_slot_q       <= ram_slot_q;
      rep_rsp_valid_q <= f3_valid_q && f3_user_q == UserReplica;
      for (int channel = 0; channel < Channels; channel++) begin
        fill_sel_q[channel] <= (f3_engine_q[channel/SlotsPerSample]
            && f3_slot_q[channel%SlotsPerSample]) ? f3_sel_q : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < Engines; engine++) begin
      if (f3_engine_q[engine]) begin
        fill_q[engine] <= '{index: f3_index_q, epoch: f3_epoch_q, chips: ram_rdata};
      end
    end
    if (f3_valid_q && f3_user_q != UserChannel) begin
      read_q <= ram_rdata;
    end
  end

  assign fill_o          = fill_q;
  assign fill_sel_o      = fill_sel_q;
  assign rep_rsp_valid_o = rep_rsp_valid_q;
  assign rep_rsp_data_o  = read_q;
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
        // The macro's read data arrive late in the clock, so the host takes
        // them from the read register one clock later.
        HostMerge: begin
          if (f3_valid_q && f3_user_q == UserHost) begin
            host_state_q <= HostMix;
          end
        end
        HostMix: begin
          host_rdata_q  <= read_q;
          host_merged_q <= (host_wdata_i & strobe_mask) | (read_q & ~strobe_mask);
          host_state_q  <= host_write_i ? HostWrite : HostDone;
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
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_taken))
  else $error("two engines granted the SRAM port");

  assert property (@(posedge clk) disable iff (!rst_n) (eng_taken & ~eng_valid_q) == '0)
  else $error("empty engine request register granted");

  assert property (@(posedge clk) disable iff (!rst_n)
      host_want && host_wait_q == WaitW'(Patience) |-> pick == UserHost)
  else $error("host access to the code SRAM passed over after its wait");

  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_i && rep_wait_q == WaitW'(Patience) && !host_want |-> pick == UserReplica)
  else $error("replica read of the code SRAM passed over after its wait");

  assert property (@(posedge clk) disable iff (!rst_n) host_done_o |-> host_req_i)
  else $error("host access completed with no request");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      f3_engine_q
  ) && $onehot0(
      f3_slot_q
  ) && (f3_engine_q != '0) == (f3_slot_q != '0))
  else $error("fetched word sent to more than one channel");

  assert property (@(posedge clk) disable iff (!rst_n)
      f3_engine_q != '0 |-> f3_valid_q && f3_user_q == UserChannel)
  else $error("channel select on a read the channels did not ask for");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
