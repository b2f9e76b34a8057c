svr_rsmp_pkg.sv
svr_rsmp_taps.sv
svr_rsmp_filter.sv
svr_rsmp_capture.sv
svr_rsmp_play.sv
svr_rsmp.sv
