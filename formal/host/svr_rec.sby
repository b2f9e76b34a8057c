[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define --top svr_rec_formal svr_pkg.sv svr_ram_2p.sv svr_rec_ring.sv svr_rec_axi.sv svr_rec_writer.sv svr_rec_formal.sv
prep -top svr_rec_formal
memory_map
opt -fast

[files]
../../rtl/svr_pkg.sv
../../rtl/host/svr_rec_ring.sv
../../rtl/host/svr_rec_axi.sv
../../rtl/host/svr_rec_writer.sv
svr_rec_formal.sv

[file svr_ram_2p.sv]
// Record data plays no part in the properties, so the buffer reads as zero.
module svr_ram_2p #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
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
  assign rdata_o = '0;
endmodule
