rtl/svr_pkg.sv
rtl/common/svr_mul.sv
rtl/common/svr_fifo.sv
rtl/common/svr_rr_arb.sv
rtl/common/svr_ram_pkg.sv
rtl/common/svr_ram_fill.sv
rtl/common/svr_ram_2p.sv
-F rtl/lock/svr_lock.f
dv/unit/lock/svr_lock_ref_pkg.sv
dv/unit/lock/svr_lock_tb.sv
