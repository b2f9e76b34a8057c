svr_acq_rsmp_stub.sv
svr_acq_code_stub.sv
svr_acq_ctx_stub.sv
svr_acq_tb.sv
