svr_ctx_engine_stub.sv
svr_ctx_tb.sv
