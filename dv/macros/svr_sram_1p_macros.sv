// Simulation stand-ins for the SG13G2 one-port SRAM macros that svr_ram_1p instantiates.

/* verilator lint_off DECLFILENAME */  // one file holds every stand-in of the family
/* verilator lint_off MULTITOP */  // the stand-ins are separate tops when the file is linted alone

// The BIST pins are accepted and left unused because the wrappers tie them
// off. The model flags any cycle with BIST mode enabled.
`define SVR_SRAM_1P_BM_BIST(name, words, bits) \
  module name ( \
      input  wire                     A_CLK, \
      input  wire                     A_MEN, \
      input  wire                     A_WEN, \
      input  wire                     A_REN, \
      input  wire [$clog2(words)-1:0] A_ADDR, \
      input  wire [         bits-1:0] A_DIN, \
      input  wire                     A_DLY, \
      output wire [         bits-1:0] A_DOUT, \
      input  wire [         bits-1:0] A_BM, \
      input  wire                     A_BIST_CLK, \
      input  wire                     A_BIST_EN, \
      input  wire                     A_BIST_MEN, \
      input  wire                     A_BIST_WEN, \
      input  wire                     A_BIST_REN, \
      input  wire [$clog2(words)-1:0] A_BIST_ADDR, \
      input  wire [         bits-1:0] A_BIST_DIN, \
      input  wire [         bits-1:0] A_BIST_BM \
  ); \
    svr_sram_1p_model #( \
        .Words(words), \
        .Bits (bits) \
    ) u_model ( \
        .clk          (A_CLK), \
        .enable_i     (A_MEN), \
        .write_i      (A_WEN), \
        .read_i       (A_REN), \
        .addr_i       (A_ADDR), \
        .din_i        (A_DIN), \
        .bit_mask_i   (A_BM), \
        .delay_i      (A_DLY), \
        .bist_enable_i(A_BIST_EN), \
        .dout_o       (A_DOUT) \
    ); \
  endmodule

/* verilator lint_off UNUSEDSIGNAL */  // BIST data pins are tied off by the wrappers
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_256x8_c3_bm_bist, 256, 8)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist, 256, 16)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 32)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_512x8_c3_bm_bist, 512, 8)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 64)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_1024x8_c2_bm_bist, 1024, 8)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist, 4096, 8)
`SVR_SRAM_1P_BM_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 16)
/* verilator lint_on UNUSEDSIGNAL */

`undef SVR_SRAM_1P_BM_BIST

// The largest macro has neither bit mask nor BIST pins
module RM_IHPSG13_1P_8192x32_c4 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [12:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT
);

  svr_sram_1p_model #(
      .Words(8192),
      .Bits (32)
  ) u_model (
      .clk          (A_CLK),
      .enable_i     (A_MEN),
      .write_i      (A_WEN),
      .read_i       (A_REN),
      .addr_i       (A_ADDR),
      .din_i        (A_DIN),
      .bit_mask_i   ('1),
      .delay_i      (A_DLY),
      .bist_enable_i(1'b0),
      .dout_o       (A_DOUT)
  );

endmodule

/* verilator lint_on MULTITOP */
/* verilator lint_on DECLFILENAME */
