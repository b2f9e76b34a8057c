rtl/svr_pkg.sv
rtl/common/svr_fifo.sv
rtl/common/svr_ram_pkg.sv
rtl/common/svr_ram_fill.sv
rtl/common/svr_ram_2p.sv
rtl/common/svr_mul.sv
-F rtl/loop/svr_loop.f
dv/unit/loop/svr_loop_ref_pkg.sv
dv/unit/loop/svr_loop_engine_stub.sv
dv/unit/loop/svr_loop_lock_stub.sv
dv/unit/loop/svr_loop_tb.sv
