// Register port of the code unit and the shared port of the slot-table RAM.
module svr_code_regs
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter type reg_req_t = svr_reg_req_t,
    parameter type reg_rsp_t = svr_reg_rsp_t,
    parameter int unsigned Users = 2  // table readers besides the host
) (
    input logic clk,
    input logic rst_n,

    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o,

    input  logic [     Users-1:0] tbl_req_i,
    input  logic [     Users-1:0] tbl_urgent_i,            // command reads
    input  logic [TableAddrW-1:0] tbl_addr_i     [Users],
    output logic [     Users-1:0] tbl_gnt_o,
    output logic [     Users-1:0] tbl_rsp_valid_o,
    output logic [  RegDataW-1:0] tbl_rsp_data_o,

    output logic                sec_we_o,
    output logic [SecWordW-1:0] sec_waddr_o,
    output logic [RegDataW-1:0] sec_wmask_o,
    output logic [RegDataW-1:0] sec_wdata_o,
    output logic                sec_len_we_o,
    output logic [ CodeSlotW:0] sec_len_index_o,  // slot and component
    output logic [ SecLenW-1:0] sec_len_o,

    output logic                 slot_write_o,       // a slot-table word as written
    output logic [CodeSlotW-1:0] slot_write_slot_o,
    output logic [SlotWordW-1:0] slot_write_word_o,
    output logic [ RegDataW-1:0] slot_write_data_o,
    output logic [ RegDataW-1:0] slot_write_mask_o,

    output logic                    guard_valid_o,
    output logic                    guard_memory_o,
    output logic                    guard_sec_o,     // a secondary word or length
    output logic [   CodeSlotW-1:0] guard_slot_o,
    output logic [CodeMemAddrW-1:0] guard_word_o,
    input  logic                    guard_done_i,
    input  logic                    guard_hit_i,
    input  logic                    guard_hold_i,
    output logic                    hold_o,          // keeps commands and replica requests out

    output logic                    mem_req_o,
    output logic                    mem_write_o,
    output logic [CodeMemAddrW-1:0] mem_addr_o,
    output logic [    RegDataW-1:0] mem_wdata_o,
    output logic [  RegDataW/8-1:0] mem_strb_o,
    input  logic                    mem_done_i,
    input  logic [    RegDataW-1:0] mem_rdata_i
);

  localparam int unsigned Ports = Users + 1;  // the host is the last
  localparam int unsigned Host = Users;

  typedef enum logic [2:0] {
    RegIdle,
    RegGuard,
    RegTable,
    RegTableRead,
    RegMemory,
    RegRespond
  } reg_state_e;

  // HOST ACCESS
  reg_state_e                  state_q;
  logic                        alive_q;
  reg_req_t                    req_q;
  logic       [TableAddrW-1:0] table_addr_q;
  logic       [  RegDataW-1:0] field_mask_q;
  logic                        sec_word_q;
  logic       [  RegDataW-1:0] rdata_q;
  logic                        error_q;

  logic                        in_table;
  logic                        in_sec;
  logic                        in_memory;
  logic       [ SlotWordW-1:0] slot_word;
  logic                        slot_word_mapped;
  logic       [  RegDataW-1:0] slot_word_mask;
  logic       [  RegDataW-1:0] strobe_mask;
  logic       [     ChipW-1:0] written_length;
  logic                        length_refused;
  logic                        capture;
  logic                        guarded;

  // TABLE PORT
  logic       [     Ports-1:0] port_req;
  logic       [     Ports-1:0] port_urgent;
  logic       [     Ports-1:0] class_req;
  logic       [     Ports-1:0] port_gnt;
  logic                        host_port_req;
  logic                        ram_req_q;
  logic                        ram_write_q;
  logic       [TableAddrW-1:0] ram_addr_q;
  logic       [  RegDataW-1:0] ram_wmask_q;
  logic       [  RegDataW-1:0] ram_wdata_q;
  logic       [     Ports-1:0] ram_reader_q;
  logic       [  RegDataW-1:0] ram_rdata;
  logic       [     Ports-1:0] read_reader_q;  // reader of the word the RAM is reading
  logic       [     Ports-1:0] rsp_reader_q;
  logic       [  RegDataW-1:0] rsp_data_q;

  // DECODE
  logic                        in_memory_q;

  assign in_memory_q = req_q.addr[RegAddrW-1:16] == CodeMemBase[RegAddrW-1:16];
  assign in_table  = reg_req_i.addr[RegAddrW-1:12] == SlotTableBase[RegAddrW-1:12];
  assign in_sec    = reg_req_i.addr[RegAddrW-1:11] == SecBase[RegAddrW-1:11];
  assign in_memory = reg_req_i.addr[RegAddrW-1:16] == CodeMemBase[RegAddrW-1:16];
  assign slot_word = reg_req_i.addr[2+:SlotWordW];

  always_comb begin
    slot_word_mapped = 1'b1;
    unique case (slot_word)
      WordCode:                        slot_word_mask = MaskCode;
      WordPilotSec, WordDataSec:       slot_word_mask = MaskSec;
      WordPilotSource, WordDataSource: slot_word_mask = MaskSource;
      4'd5, 4'd7, 4'd10, 4'd12:        slot_word_mask = MaskTaps;
      4'd6, 4'd8, 4'd11, 4'd13:        slot_word_mask = MaskInit;
      default: begin
        slot_word_mask   = '0;
        slot_word_mapped = 1'b0;
      end
    endcase
  end

  always_comb begin
    for (int byte_index = 0; byte_index < RegDataW / 8; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{req_q.strb[byte_index]}};
    end
  end

  // CODE LENGTH
  // Lengths below 128 chips and lengths whose last word would hold a single
  // chip are refused, and so is a write that sets one byte of the length
  // only, because the merged value is not known here.
  assign written_length = reg_req_i.wdata[ChipW-1:0];
  always_comb begin
    length_refused = 1'b0;
    if (slot_word == WordCode && reg_req_i.write) begin
      if (reg_req_i.strb[0] != reg_req_i.strb[1]) begin
        length_refused = 1'b1;
      end else if (reg_req_i.strb[0]) begin
        length_refused = (written_length != '0 && written_length < ChipW'(MinCodeChips))
            || written_length[WordBitW-1:0] == WordBitW'(1);
      end
    end
  end

  // IN-USE CHECK
  // Every write to the slot table, the secondary codes or the code memory is
  // checked against the codes in use before it is done.
  assign reg_req_ready_o = alive_q && state_q == RegIdle;
  assign capture = reg_req_valid_i && reg_req_ready_o;
  assign guarded         = reg_req_i.write
      && ((in_table && slot_word_mapped && !length_refused) || in_sec || in_memory);

  assign guard_valid_o = capture && guarded;
  assign guard_memory_o = in_memory;
  assign guard_sec_o     = in_sec || (in_table && (slot_word == WordPilotSec || slot_word == WordDataSec));
  assign guard_slot_o = in_table ? reg_req_i.addr[6+:CodeSlotW] : reg_req_i.addr[5+:CodeSlotW];
  assign guard_word_o = reg_req_i.addr[2+:CodeMemAddrW];
  assign hold_o          = guard_hold_i || (req_q.write
      && (state_q == RegTable || state_q == RegMemory || (state_q == RegGuard && guard_done_i)));

  assign host_port_req = state_q == RegTable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= RegIdle;
      alive_q      <= 1'b0;
      req_q        <= '0;
      table_addr_q <= '0;
      field_mask_q <= '0;
      sec_word_q   <= 1'b0;
      rdata_q      <= '0;
      error_q      <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      unique case (state_q)
        RegIdle: begin
          if (capture) begin
            req_q      <= reg_req_i;
            rdata_q    <= '0;
            error_q    <= 1'b0;
            sec_word_q <= in_sec;
            if (in_table && slot_word_mapped && !length_refused) begin
              table_addr_q <= TableAddrW'({reg_req_i.addr[6+:CodeSlotW], slot_word});
              field_mask_q <= slot_word_mask;
              state_q      <= guarded ? RegGuard : RegTable;
            end else if (in_sec) begin
              table_addr_q <= TableSecBase + TableAddrW'(reg_req_i.addr[2+:SecWordW]);
              field_mask_q <= '1;
              state_q      <= guarded ? RegGuard : RegTable;
            end else if (in_memory) begin
              state_q <= guarded ? RegGuard : RegMemory;
            end else begin
              error_q <= 1'b1;
              state_q <= RegRespond;
            end
          end
        end
        RegGuard: begin
          if (guard_done_i) begin
            if (guard_hit_i) begin
              error_q <= 1'b1;
              state_q <= RegRespond;
            end else begin
              state_q <= in_memory_q ? RegMemory : RegTable;
            end
          end
        end
        RegTable: begin
          if (port_gnt[Host]) begin
            state_q <= req_q.write ? RegRespond : RegTableRead;
          end
        end
        RegTableRead: begin
          if (rsp_reader_q[Host]) begin
            rdata_q <= rsp_data_q & field_mask_q;
            state_q <= RegRespond;
          end
        end
        RegMemory: begin
          if (mem_done_i) begin
            rdata_q <= req_q.write ? '0 : mem_rdata_i;
            state_q <= RegRespond;
          end
        end
        RegRespond: begin
          if (reg_rsp_ready_i) begin
            state_q <= RegIdle;
          end
        end
        default: state_q <= RegIdle;
      endcase
    end
  end

  assign reg_rsp_valid_o = state_q == RegRespond;
  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.rdata = rdata_q;
    reg_rsp_o.error = error_q;
  end

  assign mem_req_o = state_q == RegMemory;
  assign mem_write_o = req_q.write;
  assign mem_addr_o = req_q.addr[2+:CodeMemAddrW];
  assign mem_wdata_o = req_q.wdata;
  assign mem_strb_o = req_q.strb;

  // TABLE ARBITRATION
  // One access per clock, the address registered in front of the RAM. A
  // host write is the only write, so it needs no read-modify-write. Reads
  // for a command or a prefetch go first, because a start may reach its
  // first epoch one sample after its start sample.
  assign port_req    = {host_port_req, tbl_req_i};
  assign port_urgent = {1'b0, tbl_req_i & tbl_urgent_i};
  assign class_req   = (|port_urgent) ? port_urgent : port_req;

  svr_rr_arb #(
      .N(Ports)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (class_req),
      .accept_i(|port_req),
      .grant_o (port_gnt)
  );

  assign tbl_gnt_o = port_gnt[Users-1:0];

  logic [TableAddrW-1:0] granted_addr;

  always_comb begin
    granted_addr = port_gnt[Host] ? table_addr_q : '0;
    for (int port = 0; port < Users; port++) begin
      if (port_gnt[port]) begin
        granted_addr = granted_addr | tbl_addr_i[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req_q    <= 1'b0;
      ram_write_q  <= 1'b0;
      ram_addr_q   <= '0;
      ram_wmask_q  <= '0;
      ram_wdata_q  <= '0;
      ram_reader_q <= '0;
      read_reader_q <= '0;
      rsp_reader_q <= '0;
      rsp_data_q   <= '0;
    end else begin
      ram_req_q    <= |port_req;
      ram_write_q  <= port_gnt[Host] && req_q.write;
      ram_addr_q   <= granted_addr;
      ram_wmask_q  <= strobe_mask;
      ram_wdata_q  <= req_q.wdata & field_mask_q;
      ram_reader_q <= (port_gnt[Host] && req_q.write) ? '0 : port_gnt;
      read_reader_q <= ram_reader_q;
      rsp_reader_q <= read_reader_q;
      if (|read_reader_q) begin
        rsp_data_q <= ram_rdata;
      end
    end
  end

  svr_ram_1p #(
      .Depth   (TableDepth),
      .Width   (RegDataW),
      .MaskGran(8)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (ram_req_q),
      .we_i   (ram_write_q),
      .addr_i (ram_addr_q),
      .wmask_i(ram_wmask_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  // The macro's read data arrive late in the clock, so every reader gets
  // them from a register.
  assign tbl_rsp_valid_o = rsp_reader_q[Users-1:0];
  assign tbl_rsp_data_o  = rsp_data_q;

  // SECONDARY CODE COPIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_we_o          <= 1'b0;
      sec_waddr_o       <= '0;
      sec_wmask_o       <= '0;
      sec_wdata_o       <= '0;
      sec_len_we_o      <= 1'b0;
      sec_len_index_o   <= '0;
      sec_len_o         <= '0;
      slot_write_o      <= 1'b0;
      slot_write_slot_o <= '0;
      slot_write_word_o <= '0;
      slot_write_data_o <= '0;
      slot_write_mask_o <= '0;
    end else begin
      slot_write_o <= port_gnt[Host] && req_q.write && !sec_word_q;
      slot_write_slot_o <= table_addr_q[SlotWordW+:CodeSlotW];
      slot_write_word_o <= table_addr_q[SlotWordW-1:0];
      slot_write_data_o <= req_q.wdata & field_mask_q;
      slot_write_mask_o <= strobe_mask & field_mask_q;
      sec_we_o <= port_gnt[Host] && req_q.write && sec_word_q;
      sec_waddr_o <= table_addr_q[SecWordW-1:0];
      sec_wmask_o <= strobe_mask;
      sec_wdata_o <= req_q.wdata;
      sec_len_we_o <= port_gnt[Host] && req_q.write && !sec_word_q && req_q.strb[0]
          && (table_addr_q[SlotWordW-1:0] == WordPilotSec
          || table_addr_q[SlotWordW-1:0] == WordDataSec);
      sec_len_index_o <= {
        table_addr_q[SlotWordW+:CodeSlotW], table_addr_q[SlotWordW-1:0] == WordDataSec
      };
      sec_len_o <= req_q.wdata[SecLenW-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid_o && !reg_rsp_ready_i
      |=> reg_rsp_valid_o && $stable(
      reg_rsp_o
  ))
  else $error("register response withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_reader_q))
  else $error("two readers of one table response");

  assert property (@(posedge clk) disable iff (!rst_n) |port_req |-> $onehot(port_gnt))
  else $error("table port requested and not granted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
