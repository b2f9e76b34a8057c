svr_fifo_check.sv
svr_rr_arb_check.sv
svr_ram_1p_check.sv
svr_ram_2p_check.sv
svr_common_tb.sv
