// Scheduler and read pipeline of the single code SRAM port.
module svr_code_fetch
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter int unsigned Engines  = 16,
    parameter int unsigned Patience = 16   // clocks a low-priority user waits before it wins
) (
    input logic clk,
    input logic rst_n,

    input  logic              mem_valid_i,
    output logic              mem_ready_o,
    input  svr_code_mem_req_t mem_i,

    output logic          [  Engines-1:0] fill_hot_o,   // engine of the word read in this clock
    output svr_word_tag_t                 fill_tag_o,
    output logic          [CodeWordW-1:0] fill_chips_o,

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

  // PORT PRIORITY
  // Engine reads go first, in the order the lookup queued them. A host
  // access or replica read that has waited its patience goes before them.
  user_e pick;

  always_comb begin
    pick = UserNone;
    if (host_want && host_wait_q == WaitW'(Patience)) begin
      pick = UserHost;
    end else if (rep_req_i && rep_wait_q == WaitW'(Patience)) begin
      pick = UserReplica;
    end else if (mem_valid_i) begin
      pick = UserChannel;
    end else if (rep_req_i) begin
      pick = UserReplica;
    end else if (host_want) begin
      pick = UserHost;
    end
  end

  assign mem_ready_o = pick == UserChannel;
  assign rep_gnt_o   = pick == UserReplica;

  // SRAM ACCESS
  logic                             ram_req_q;
  logic                             ram_write_q;
  user_e                            ram_user_q;
  logic          [CodeMemAddrW-1:0] ram_addr_q;
  svr_word_tag_t                    ram_tag_q;
  logic          [     Engines-1:0] ram_engine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q  <= '0;
      rep_wait_q   <= '0;
      ram_req_q    <= 1'b0;
      ram_write_q  <= 1'b0;
      ram_user_q   <= UserNone;
      ram_addr_q   <= '0;
      ram_tag_q    <= '0;
      ram_engine_q <= '0;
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

      ram_req_q   <= pick != UserNone;
      ram_write_q <= pick == UserHost && host_want_write;
      ram_user_q  <= pick;
      ram_tag_q   <= mem_i.tag;
      for (int engine = 0; engine < Engines; engine++) begin
        ram_engine_q[engine] <= pick == UserChannel && mem_i.engine == EngineW'(engine);
      end
      unique case (pick)
        UserHost:    ram_addr_q <= host_addr_i;
        UserReplica: ram_addr_q <= rep_addr_i;
        default:     ram_addr_q <= mem_i.addr;
      endcase
    end
  end

  // The code SRAM is built as two banks of one macro each, so that a
  // macro's output reaches a register with no logic in between. The macro
  // delivers its data about 9.4 ns after the clock at the slow corner.
  localparam int unsigned Banks = 2;
  localparam int unsigned BankAddrW = CodeMemAddrW - 1;

  logic [CodeWordW-1:0] bank_rdata[Banks];
  logic                 ram_bank;

  assign ram_bank = ram_addr_q[CodeMemAddrW-1];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    svr_ram_1p #(
        .Depth   (CodeMemWords / Banks),
        .Width   (CodeWordW),
        .MaskGran(CodeWordW)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (ram_req_q && ram_bank == 1'(bank)),
        .we_i   (ram_write_q),
        .addr_i (ram_addr_q[BankAddrW-1:0]),
        .wmask_i('1),
        .wdata_i(host_merged_q),
        .rdata_o(bank_rdata[bank])
    );
  end

  // READ DATA
  // Both banks are registered in every clock with no enable, and the bank
  // is picked behind the registers. A macro holds its output until its next
  // read, so the registers hold a read for the one clock after it, which is
  // all that the engines, the replica stream and the host sequence use.
  logic                          f3_valid_q;
  user_e                         f3_user_q;
  svr_word_tag_t                 f3_tag_q;
  logic          [  Engines-1:0] f3_engine_q;
  logic                          f3_bank_q;
  logic                          read_bank_q;
  logic          [CodeWordW-1:0] read_q          [Banks];
  logic          [CodeWordW-1:0] read_word;
  logic          [  Engines-1:0] fill_hot_q;
  svr_word_tag_t                 fill_tag_q;
  logic                          rep_rsp_valid_q;
  logic          [ RegDataW-1:0] host_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_valid_q      <= 1'b0;
      f3_user_q       <= UserNone;
      f3_tag_q        <= '0;
      f3_engine_q     <= '0;
      f3_bank_q       <= 1'b0;
      read_bank_q     <= 1'b0;
      fill_hot_q      <= '0;
      fill_tag_q      <= '0;
      rep_rsp_valid_q <= 1'b0;
    end else begin
      f3_valid_q      <= ram_req_q && !ram_write_q;
      f3_user_q       <= ram_user_q;
      f3_tag_q        <= ram_tag_q;
      f3_engine_q     <= ram_engine_q;
      f3_bank_q       <= ram_bank;
      read_bank_q     <= f3_bank_q;
      fill_hot_q      <= f3_engine_q;
      fill_tag_q      <= f3_tag_q;
      rep_rsp_valid_q <= f3_valid_q && f3_user_q == UserReplica;
    end
  end

  always_ff @(posedge clk) begin
    read_q <= bank_rdata;
  end

  assign read_word       = read_q[read_bank_q];
  assign fill_hot_o      = fill_hot_q;
  assign fill_tag_o      = fill_tag_q;
  assign fill_chips_o    = read_word;
  assign rep_rsp_valid_o = rep_rsp_valid_q;
  assign rep_rsp_data_o  = read_word;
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
            host_state_q <= HostMix;
          end
        end
        HostMix: begin
          host_rdata_q  <= read_word;
          host_merged_q <= (host_wdata_i & strobe_mask) | (read_word & ~strobe_mask);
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
  assert property (@(posedge clk) disable iff (!rst_n)
      host_want && host_wait_q == WaitW'(Patience) |-> pick == UserHost)
  else $error("host access to the code SRAM passed over after its wait");

  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_i && rep_wait_q == WaitW'(Patience) && !host_want |-> pick == UserReplica)
  else $error("replica read of the code SRAM passed over after its wait");

  assert property (@(posedge clk) disable iff (!rst_n) host_done_o |-> host_req_i)
  else $error("host access completed with no request");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(f3_engine_q))
  else $error("code SRAM word sent to more than one engine");

  assert property (@(posedge clk) disable iff (!rst_n)
      f3_engine_q != '0 |-> f3_valid_q && f3_user_q == UserChannel)
  else $error("engine word on a read the engines did not ask for");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
