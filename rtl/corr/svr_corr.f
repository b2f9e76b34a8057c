rtl/corr/svr_corr_nco.sv
rtl/corr/svr_corr_wipe.sv
rtl/corr/svr_corr_arms.sv
rtl/corr/svr_corr_accum.sv
rtl/corr/svr_corr_engine.sv
rtl/corr/svr_corr.sv
