svr_axil_slave.sv
svr_host_regs.sv
svr_rec_ring.sv
svr_rec_axi.sv
svr_rec_writer.sv
svr_host.sv
