// Simulation stand-ins for the SG13G2 two-port SRAM macros that svr_ram_2p instantiates.

/* verilator lint_off DECLFILENAME */  // one file holds every stand-in of the family
/* verilator lint_off MULTITOP */  // the stand-ins are separate tops when the file is linted alone

// The BIST pins are accepted and left unused because the wrappers tie them
// off. The model flags any cycle with BIST mode enabled.
`define SVR_SRAM_2P_BM_BIST(name, words, bits) \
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
      input  wire [         bits-1:0] A_BIST_BM, \
      input  wire                     B_CLK, \
      input  wire                     B_MEN, \
      input  wire                     B_WEN, \
      input  wire                     B_REN, \
      input  wire [$clog2(words)-1:0] B_ADDR, \
      input  wire [         bits-1:0] B_DIN, \
      input  wire                     B_DLY, \
      output wire [         bits-1:0] B_DOUT, \
      input  wire [         bits-1:0] B_BM, \
      input  wire                     B_BIST_CLK, \
      input  wire                     B_BIST_EN, \
      input  wire                     B_BIST_MEN, \
      input  wire                     B_BIST_WEN, \
      input  wire                     B_BIST_REN, \
      input  wire [$clog2(words)-1:0] B_BIST_ADDR, \
      input  wire [         bits-1:0] B_BIST_DIN, \
      input  wire [         bits-1:0] B_BIST_BM \
  ); \
    svr_sram_2p_model #( \
        .Words(words), \
        .Bits (bits) \
    ) u_model ( \
        .a_clk          (A_CLK), \
        .a_enable_i     (A_MEN), \
        .a_write_i      (A_WEN), \
        .a_read_i       (A_REN), \
        .a_addr_i       (A_ADDR), \
        .a_din_i        (A_DIN), \
        .a_bit_mask_i   (A_BM), \
        .a_delay_i      (A_DLY), \
        .a_bist_enable_i(A_BIST_EN), \
        .a_dout_o       (A_DOUT), \
        .b_clk          (B_CLK), \
        .b_enable_i     (B_MEN), \
        .b_write_i      (B_WEN), \
        .b_read_i       (B_REN), \
        .b_addr_i       (B_ADDR), \
        .b_din_i        (B_DIN), \
        .b_bit_mask_i   (B_BM), \
        .b_delay_i      (B_DLY), \
        .b_bist_enable_i(B_BIST_EN), \
        .b_dout_o       (B_DOUT) \
    ); \
  endmodule

/* verilator lint_off UNUSEDSIGNAL */  // BIST data pins are tied off by the wrappers
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_256x8_c2_bm_bist, 256, 8)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist, 256, 16)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 32)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_512x8_c2_bm_bist, 512, 8)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist, 512, 16)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist, 512, 32)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 16)
`SVR_SRAM_2P_BM_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 32)
/* verilator lint_on UNUSEDSIGNAL */

`undef SVR_SRAM_2P_BM_BIST

// The smallest macro has neither bit mask nor BIST pins
module RM_IHPSG13_2P_64x32_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT
);

  svr_sram_2p_model #(
      .Words(64),
      .Bits (32)
  ) u_model (
      .a_clk          (A_CLK),
      .a_enable_i     (A_MEN),
      .a_write_i      (A_WEN),
      .a_read_i       (A_REN),
      .a_addr_i       (A_ADDR),
      .a_din_i        (A_DIN),
      .a_bit_mask_i   ('1),
      .a_delay_i      (A_DLY),
      .a_bist_enable_i(1'b0),
      .a_dout_o       (A_DOUT),
      .b_clk          (B_CLK),
      .b_enable_i     (B_MEN),
      .b_write_i      (B_WEN),
      .b_read_i       (B_REN),
      .b_addr_i       (B_ADDR),
      .b_din_i        (B_DIN),
      .b_bit_mask_i   ('1),
      .b_delay_i      (B_DLY),
      .b_bist_enable_i(1'b0),
      .b_dout_o       (B_DOUT)
  );

endmodule

/* verilator lint_on MULTITOP */
/* verilator lint_on DECLFILENAME */
