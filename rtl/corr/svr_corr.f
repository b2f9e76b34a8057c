svr_corr_nco.sv
svr_corr_wipe.sv
svr_corr_arms.sv
svr_corr_accum.sv
svr_corr_window.sv
svr_corr_engine.sv
svr_corr.sv
