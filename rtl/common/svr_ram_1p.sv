// One-port RAM with one cycle of read latency, mapped to SG13G2 SRAM macros under SVR_SRAM_MACROS.

`define SVR_RAM_1P_BM_BIST(name) \
  name u_macro ( \
      .A_CLK      (clk), \
      .A_MEN      (enable), \
      .A_WEN      (write), \
      .A_REN      (read), \
      .A_ADDR     (macro_addr), \
      .A_DIN      (din), \
      .A_DLY      (1'b1), \
      .A_DOUT     (dout), \
      .A_BM       (bit_mask), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
  );

module svr_ram_1p #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned MaskGran = 1,  // bits per write-mask group
    parameter int unsigned Latency = 1,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wmask_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  localparam int unsigned Groups = Width / MaskGran;
  localparam bit WholeWord = MaskGran >= Width;

  // MACRO CHOICE
  localparam bit UseMacros = svr_ram_pkg::use_macros(Depth, Width);
  localparam svr_ram_pkg::shape_t Shape = svr_ram_pkg::macro_shape(1'b0, Depth, Width, WholeWord);
  localparam int unsigned MacroDepth = Shape.depth;
  localparam int unsigned MacroWidth = Shape.width;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam bit MacroMasked = Shape.masked;

    logic [MacroAddrBits-1:0] macro_addr;
    logic [      RowBits-1:0] row;
    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] row_rdata    [Rows];

    assign macro_addr   = MacroAddrBits'(addr_i);
    assign row          = RowBits'(32'(addr_i) >> MacroAddrBits);
    assign padded_wdata = PaddedWidth'(wdata_i);

    // OUTPUT ROW SELECT
    // The row mux sits after the macro outputs, so only its select is
    // registered and the data keeps its single cycle of latency.
    if (Rows > 1) begin : g_row_mux
      logic [RowBits-1:0] row_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q <= '0;
        end else if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = row_rdata[row_q][Width-1:0];
    end else begin : g_single_row
      assign rdata_o = row_rdata[0][Width-1:0];
    end

`ifdef SVR_SRAM_MACROS
    // MACRO TILES
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic                  enable;
        logic                  write;
        logic                  read;
        logic [MacroWidth-1:0] din;
        logic [MacroWidth-1:0] dout;

        assign enable = req_i && row == RowBits'(row_index);
        assign write = we_i && (MacroMasked || wmask_i[0]);
        assign read = !we_i;
        assign din = padded_wdata[column*MacroWidth+:MacroWidth];
        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = dout;

        if (MacroMasked) begin : g_masked
          logic [MacroWidth-1:0] bit_mask;

          assign bit_mask = MacroWidth'(PaddedWidth'(wmask_i) >> (column * MacroWidth));

          if (MacroDepth == 64 && MacroWidth == 64) begin : g_64x64
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist)
          end else if (MacroDepth == 256 && MacroWidth == 8) begin : g_256x8
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_256x8_c3_bm_bist)
          end else if (MacroDepth == 256 && MacroWidth == 16) begin : g_256x16
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist)
          end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end else if (MacroDepth == 256 && MacroWidth == 64) begin : g_256x64
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_512x8_c3_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 16) begin : g_512x16
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 32) begin : g_512x32
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end else if (MacroDepth == 512 && MacroWidth == 64) begin : g_512x64
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end else if (MacroDepth == 1024 && MacroWidth == 8) begin : g_1024x8
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_1024x8_c2_bm_bist)
          end else if (MacroDepth == 1024 && MacroWidth == 16) begin : g_1024x16
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end else if (MacroDepth == 1024 && MacroWidth == 32) begin : g_1024x32
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end else if (MacroDepth == 1024 && MacroWidth == 64) begin : g_1024x64
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          end else if (MacroDepth == 2048 && MacroWidth == 64) begin : g_2048x64
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist)
          end else if (MacroDepth == 4096 && MacroWidth == 8) begin : g_4096x8
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist)
          end else if (MacroDepth == 4096 && MacroWidth == 16) begin : g_4096x16
            `SVR_RAM_1P_BM_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist)
          end else begin : g_no_shape
            $error("svr_ram_1p has no macro of %0dx%0d", MacroDepth, MacroWidth);
          end
        end else begin : g_8192x32
          RM_IHPSG13_1P_8192x32_c4 u_macro (
              .A_CLK (clk),
              .A_MEN (enable),
              .A_WEN (write),
              .A_REN (read),
              .A_ADDR(macro_addr),
              .A_DIN (din),
              .A_DLY (1'b1),
              .A_DOUT(dout)
          );
        end

      end
    end
`endif
  end else begin : g_flop
    logic [Width-1:0] memory  [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (req_i && we_i) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          if (wmask_i[group*MaskGran]) begin
            memory[addr_i][group*MaskGran+:MaskGran] <= wdata_i[group*MaskGran+:MaskGran];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (req_i && !we_i) begin
        rdata_q <= memory[addr_i];
      end
    end

    svr_ram_fill #(
        .Depth(Depth),
        .Width(Width)
    ) u_fill (
        .clk    (clk),
        .we_i   (req_i && we_i),
        .waddr_i(addr_i),
        .re_i   (req_i && !we_i),
        .raddr_i(addr_i),
        .rdata_i(rdata_q),
        .rdata_o(rdata_o)
    );
  end

  // PARAMETER CHECKS
  if (Latency != 1) begin : g_bad_latency
    $error("svr_ram_1p supports a read latency of one cycle only");
  end
  if (MaskGran == 0 || Width % MaskGran != 0) begin : g_bad_mask
    $error("svr_ram_1p needs MaskGran to divide Width");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) req_i |-> 32'(addr_i) < Depth)
  else $error("address beyond the RAM depth");

  for (genvar group = 0; group < Groups; group++) begin : g_mask_groups
    assert property (@(posedge clk) disable iff (!rst_n)
        req_i && we_i |-> wmask_i[group*MaskGran+:MaskGran] inside {'0, '1})
    else $error("write mask splits a group of %0d bits", MaskGran);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

`undef SVR_RAM_1P_BM_BIST
