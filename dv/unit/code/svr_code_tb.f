svr_code_tb_pkg.sv
svr_code_tb.sv
