svr_sync_rst.sv
svr_mul.sv
svr_fifo.sv
svr_reg_slice.sv
svr_rr_arb.sv
svr_ram_pkg.sv
svr_ram_fill.sv
svr_ram_1p.sv
svr_ram_2p.sv
