svr_dfe_pkg.sv
svr_dfe_retime.sv
svr_dfe_front.sv
svr_dfe_mul.sv
svr_dfe_notch.sv
svr_dfe_agc.sv
svr_dfe_regs.sv
svr_dfe_band.sv
svr_dfe.sv
