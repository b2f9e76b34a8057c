// Two-port RAM with one write and one read port, mapped to SG13G2 SRAM macros under SVR_SRAM_MACROS.

`define SVR_RAM_2P_BM_BIST(name) \
  name u_macro ( \
      .A_CLK      (clk), \
      .A_MEN      (write_enable), \
      .A_WEN      (1'b1), \
      .A_REN      (1'b0), \
      .A_ADDR     (write_macro_addr), \
      .A_DIN      (din), \
      .A_DLY      (1'b1), \
      .A_DOUT     (), \
      .A_BM       (bit_mask), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0), \
      .B_CLK      (clk), \
      .B_MEN      (read_enable), \
      .B_WEN      (1'b0), \
      .B_REN      (1'b1), \
      .B_ADDR     (read_macro_addr), \
      .B_DIN      ('0), \
      .B_DLY      (1'b1), \
      .B_DOUT     (dout), \
      .B_BM       ('0), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR('0), \
      .B_BIST_DIN ('0), \
      .B_BIST_BM  ('0) \
  );

module svr_ram_2p #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned MaskGran = 1,  // bits per write-mask group
    parameter int unsigned Latency = 1,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wmask_i,
    input  logic [   Width-1:0] wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o
);

  // A read and a write of the same address in one cycle return the old data.

  localparam int unsigned Groups = Width / MaskGran;
  localparam bit WholeWord = MaskGran >= Width;

  // MACRO CHOICE
  localparam bit UseMacros = svr_ram_pkg::use_macros(Depth, Width);
  localparam svr_ram_pkg::shape_t Shape = svr_ram_pkg::macro_shape(1'b1, Depth, Width, WholeWord);
  localparam int unsigned MacroDepth = Shape.depth;
  localparam int unsigned MacroWidth = Shape.width;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam bit MacroMasked = Shape.masked;

    logic                     buffer_valid_q;
    logic [     AddrBits-1:0] buffer_addr_q;
    logic [        Width-1:0] buffer_data_q;
    logic [       Groups-1:0] buffer_groups_q;
    logic [       Groups-1:0] write_groups;
    logic                     write_hit;
    logic                     read_hit;
    logic                     commit_direct;
    logic                     commit_buffer;
    logic                     commit_valid;
    logic [     AddrBits-1:0] commit_addr;
    logic [        Width-1:0] commit_data;
    logic [       Groups-1:0] commit_groups;
    logic [        Width-1:0] bypass_data_q;
    logic [       Groups-1:0] bypass_groups_q;
    logic [MacroAddrBits-1:0] write_macro_addr;
    logic [MacroAddrBits-1:0] read_macro_addr;
    logic [      RowBits-1:0] write_row;
    logic [      RowBits-1:0] read_row;
    logic [  PaddedWidth-1:0] padded_data;
    logic [  PaddedWidth-1:0] row_rdata        [Rows];
    logic [        Width-1:0] macro_rdata;

    // WRITE BUFFER
    // The macros do not resolve a read and a write of one address in the same
    // cycle, so every write waits in a one-word buffer and is committed on a
    // later cycle in which the read port is elsewhere. A write to the buffered
    // address merges into it. A write that arrives while the read port is on
    // the buffered address goes to the macro directly, because its address
    // then differs from the read address. Reads of the buffered address take
    // the buffered groups over the macro data.
    for (genvar group = 0; group < Groups; group++) begin : g_write_groups
      assign write_groups[group] = wmask_i[group*MaskGran];
    end

    assign write_hit     = buffer_valid_q && waddr_i == buffer_addr_q;
    assign read_hit      = buffer_valid_q && re_i && raddr_i == buffer_addr_q;
    assign commit_direct = we_i && !write_hit && read_hit;
    assign commit_buffer = buffer_valid_q && !read_hit && !(we_i && write_hit);
    assign commit_valid  = commit_direct || commit_buffer;
    assign commit_addr   = commit_direct ? waddr_i : buffer_addr_q;
    assign commit_data   = commit_direct ? wdata_i : buffer_data_q;
    assign commit_groups = commit_direct ? write_groups : buffer_groups_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_valid_q <= 1'b0;
      end else if (we_i && !commit_direct) begin
        buffer_valid_q <= 1'b1;
      end else if (commit_buffer) begin
        buffer_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (we_i && write_hit) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          if (write_groups[group]) begin
            buffer_data_q[group*MaskGran+:MaskGran] <= wdata_i[group*MaskGran+:MaskGran];
          end
        end
        buffer_groups_q <= buffer_groups_q | write_groups;
      end else if (we_i && !commit_direct) begin
        buffer_addr_q   <= waddr_i;
        buffer_data_q   <= wdata_i;
        buffer_groups_q <= write_groups;
      end
    end

    // READ BYPASS
    // The bypass word is taken only on a hit, so the read enable reaches the
    // macros and the group flags and not every bit of the word. After a read
    // that misses, the cleared flags hide the word.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_groups_q <= '0;
      end else if (re_i) begin
        bypass_groups_q <= read_hit ? buffer_groups_q : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_hit) begin
        bypass_data_q <= buffer_data_q;
      end
    end

    for (genvar group = 0; group < Groups; group++) begin : g_read_groups
      assign rdata_o[group*MaskGran+:MaskGran] = bypass_groups_q[group] ?
          bypass_data_q[group*MaskGran+:MaskGran] : macro_rdata[group*MaskGran+:MaskGran];
    end

    // ADDRESS SPLIT
    assign write_macro_addr = MacroAddrBits'(commit_addr);
    assign read_macro_addr  = MacroAddrBits'(raddr_i);
    assign write_row        = RowBits'(32'(commit_addr) >> MacroAddrBits);
    assign read_row         = RowBits'(32'(raddr_i) >> MacroAddrBits);
    assign padded_data      = PaddedWidth'(commit_data);

    // OUTPUT ROW SELECT
    // Only the select of the row mux is registered, so the data keeps its
    // single cycle of latency.
    if (Rows > 1) begin : g_row_mux
      logic [RowBits-1:0] read_row_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign macro_rdata = row_rdata[read_row_q][Width-1:0];
    end else begin : g_single_row
      assign macro_rdata = row_rdata[0][Width-1:0];
    end

`ifdef SVR_SRAM_MACROS
    // MACRO TILES
    // Port A of every macro writes and port B reads.
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic                  write_enable;
        logic                  read_enable;
        logic [MacroWidth-1:0] din;
        logic [MacroWidth-1:0] dout;

        assign write_enable = commit_valid && write_row == RowBits'(row_index) &&
            (MacroMasked || commit_groups[0]);
        assign read_enable = re_i && read_row == RowBits'(row_index);
        assign din = padded_data[column*MacroWidth+:MacroWidth];
        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = dout;

        /* verilator lint_off PINCONNECTEMPTY */  // port A only writes and leaves its output open
        if (MacroMasked) begin : g_masked
          logic [MacroWidth-1:0] bit_mask;

          for (genvar bit_index = 0; bit_index < MacroWidth; bit_index++) begin : g_bit_mask
            localparam int unsigned WordBit = column * MacroWidth + bit_index;

            if (WordBit < Width) begin : g_word
              assign bit_mask[bit_index] = commit_groups[WordBit/MaskGran];
            end else begin : g_pad
              assign bit_mask[bit_index] = 1'b0;
            end
          end

          if (MacroDepth == 256 && MacroWidth == 8) begin : g_256x8
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_256x8_c2_bm_bist)
          end else if (MacroDepth == 256 && MacroWidth == 16) begin : g_256x16
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_512x8_c2_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 16) begin : g_512x16
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 32) begin : g_512x32
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end else if (MacroDepth == 1024 && MacroWidth == 16) begin : g_1024x16
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end else if (MacroDepth == 1024 && MacroWidth == 32) begin : g_1024x32
            `SVR_RAM_2P_BM_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end else begin : g_no_shape
            $error("svr_ram_2p has no macro of %0dx%0d", MacroDepth, MacroWidth);
          end
        end else begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk),
              .A_MEN (write_enable),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(write_macro_addr),
              .A_DIN (din),
              .A_DLY (1'b1),
              .A_DOUT(),
              .B_CLK (clk),
              .B_MEN (read_enable),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(read_macro_addr),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(dout)
          );
        end
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end
`endif

  end else begin : g_flop
    logic [Width-1:0] memory  [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we_i) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          if (wmask_i[group*MaskGran]) begin
            memory[waddr_i][group*MaskGran+:MaskGran] <= wdata_i[group*MaskGran+:MaskGran];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (re_i) begin
        rdata_q <= memory[raddr_i];
      end
    end

    svr_ram_fill #(
        .Depth(Depth),
        .Width(Width)
    ) u_fill (
        .clk    (clk),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_i(rdata_q),
        .rdata_o(rdata_o)
    );
  end

  // PARAMETER CHECKS
  if (Latency != 1) begin : g_bad_latency
    $error("svr_ram_2p supports a read latency of one cycle only");
  end
  if (MaskGran == 0 || Width % MaskGran != 0) begin : g_bad_mask
    $error("svr_ram_2p needs MaskGran to divide Width");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) we_i |-> 32'(waddr_i) < Depth)
  else $error("write address beyond the RAM depth");

  assert property (@(posedge clk) disable iff (!rst_n) re_i |-> 32'(raddr_i) < Depth)
  else $error("read address beyond the RAM depth");

  for (genvar group = 0; group < Groups; group++) begin : g_mask_groups
    assert property (@(posedge clk) disable iff (!rst_n)
        we_i |-> wmask_i[group*MaskGran+:MaskGran] inside {'0, '1})
    else $error("write mask splits a group of %0d bits", MaskGran);
  end

  if (UseMacros) begin : g_macro_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        g_macro.commit_valid && re_i |-> g_macro.commit_addr != raddr_i)
    else $error("macro write and read of the same address in one cycle");

    assert property (@(posedge clk) disable iff (!rst_n)
        we_i && g_macro.write_hit |-> !g_macro.commit_valid)
    else $error("write merged into the buffer while it was committed");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

`undef SVR_RAM_2P_BM_BIST
