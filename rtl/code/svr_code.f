svr_code_pkg.sv
svr_code_gold.sv
svr_code_loader.sv
svr_code_lookup.sv
svr_code_fetch.sv
svr_code_regs.sv
svr_code_sec.sv
svr_code_replica.sv
svr_code_guard.sv
svr_code.sv
