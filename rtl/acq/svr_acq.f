svr_acq_pkg.sv
svr_acq_ram.sv
svr_acq_mac.sv
svr_acq_divide.sv
svr_acq_regs.sv
svr_acq_replica.sv
svr_acq_feed.sv
svr_acq_input.sv
svr_acq_ncoh.sv
svr_acq_peak.sv
svr_acq_interp.sv
svr_acq_handoff.sv
svr_acq_record.sv
svr_acq_ctrl.sv
svr_acq.sv
