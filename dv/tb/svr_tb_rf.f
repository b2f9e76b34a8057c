dv/tb/svr_rf_pkg.sv
dv/tb/svr_rf_model.sv
