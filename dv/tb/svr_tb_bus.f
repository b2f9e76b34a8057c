dv/tb/svr_axi_mem.sv
dv/tb/svr_ring_sb.sv
dv/tb/svr_axil_host.sv
