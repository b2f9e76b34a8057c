// Read data of a flop RAM, with words never written replaced by a fill pattern in simulation.
module svr_ram_fill #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    input  logic [   Width-1:0] rdata_i,
    output logic [   Width-1:0] rdata_o
);

`ifndef SYNTHESIS
  // UNWRITTEN WORDS
  // A word never written reads as zero under +svr_ram_zero and otherwise
  // as a fixed pattern of its address. Designs must not depend on either.
  bit                      written     [Depth];
  bit                      fill_zero;
  int unsigned             fill_seed;
  logic                    unwritten_q;
  logic        [Width-1:0] fill_q;

  function automatic logic [Width-1:0] fill_pattern(int unsigned address);
    logic [Width-1:0] word = '0;
    int unsigned state = fill_seed ^ (address * 32'h9e37_79b9);
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      state = state * 32'd1664525 + 32'd1013904223;
      word  = Width'({word, state});
    end
    return word;
  endfunction

  initial begin
    fill_zero = $test$plusargs("svr_ram_zero");
    fill_seed = $urandom;
  end

  always @(posedge clk) begin
    if (we_i) begin
      written[waddr_i] <= 1'b1;
    end
    if (re_i) begin
      unwritten_q <= !written[raddr_i];
      fill_q      <= fill_zero ? '0 : fill_pattern(32'(raddr_i));
    end
  end

  assign rdata_o = unwritten_q ? fill_q : rdata_i;
`else
  assign rdata_o = rdata_i;
`endif

endmodule
