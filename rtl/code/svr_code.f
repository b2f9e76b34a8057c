svr_code_pkg.sv
svr_code_chan.sv
svr_code_lfsr.sv
svr_code_fetch.sv
svr_code_regs.sv
svr_code_sec.sv
svr_code_replica.sv
svr_code_view.sv
svr_code_guard.sv
svr_code.sv
