svr_pkg.sv
-F common/svr_common.f
-F dfe/svr_dfe.f
-F code/svr_code.f
-F corr/svr_corr.f
-F ctx/svr_ctx.f
-F loop/svr_loop.f
-F lock/svr_lock.f
-F rsmp/svr_rsmp.f
-F fft/svr_fft.f
-F acq/svr_acq.f
-F host/svr_host.f
svr_top.sv
