// Secondary code chips and lengths with two read ports of fixed latency.
module svr_code_sec
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter type sec_req_t = svr_sec_req_t,
    parameter type sec_rsp_t = svr_sec_rsp_t,
    parameter int unsigned Readers = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                we_i,
    input logic [SecWordW-1:0] waddr_i,
    input logic [RegDataW-1:0] wmask_i,
    input logic [RegDataW-1:0] wdata_i,
    input logic                len_we_i,
    input logic [ CodeSlotW:0] len_index_i,
    input logic [ SecLenW-1:0] len_i,

    input  sec_req_t sec_req_i[Readers],
    output sec_rsp_t sec_rsp_o[Readers]
);

  localparam int unsigned Codes = 2 * CodeSlots;
  localparam int unsigned WordSelW = SecIdxW - WordBitW;

  // READERS
  // The chip word is read in the request clock from a RAM of the reader's
  // own, and the bit is picked one clock later. The length RAM is read one
  // clock late from a registered copy of the code, and its output is the
  // answer. Its read mux would otherwise load the request port with 128
  // selects per bit in front of the chip RAM's address.
  for (genvar reader = 0; reader < Readers; reader++) begin : g_reader
    logic     [ CodeSlotW:0] code;
    logic     [ CodeSlotW:0] code_q;
    logic     [SecWordW-1:0] raddr;
    logic     [RegDataW-1:0] rdata;
    logic     [ SecLenW-1:0] length;
    logic     [WordBitW-1:0] bit_q;
    logic                    chip_q;
    sec_rsp_t                rsp;

    assign code  = {sec_req_i[reader].slot, sec_req_i[reader].comp};
    assign raddr = {code, sec_req_i[reader].index[SecIdxW-1-:WordSelW]};

    svr_ram_2p #(
        .Depth   (CodeSlots * Comps * SecChipsMax / CodeWordW),
        .Width   (RegDataW),
        .MaskGran(8)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wmask_i(wmask_i),
        .wdata_i(wdata_i),
        .re_i   (1'b1),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    svr_ram_2p #(
        .Depth   (Codes),
        .Width   (SecLenW),
        .MaskGran(SecLenW)
    ) u_lengths (
        .clk    (clk),
        .rst_n  (rst_n),
        .we_i   (len_we_i),
        .waddr_i(len_index_i),
        .wmask_i('1),
        .wdata_i(len_i),
        .re_i   (1'b1),
        .raddr_i(code_q),
        .rdata_o(length)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q <= '0;
        bit_q  <= '0;
        chip_q <= 1'b0;
      end else begin
        code_q <= code;
        bit_q  <= sec_req_i[reader].index[WordBitW-1:0];
        chip_q <= rdata[bit_q];
      end
    end

    always_comb begin
      rsp        = '0;
      rsp.chip   = chip_q;
      rsp.length = length;
    end

    assign sec_rsp_o[reader] = rsp;
  end

  // PARAMETER CHECKS
  if (SecChipsMax != 4 * CodeWordW) begin : g_bad_words
    $error("secondary codes are laid out as four words per component");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(we_i && len_we_i))
  else $error("chip word and length written in one clock");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
