rtl/svr_pkg.sv
rtl/common/svr_fifo.sv
-F rtl/corr/svr_corr.f
dv/unit/corr/svr_corr_ref_pkg.sv
dv/unit/corr/svr_corr_tb.sv
