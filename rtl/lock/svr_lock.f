svr_lock_pkg.sv
svr_lock_delay.sv
svr_lock_square.sv
svr_lock_product.sv
svr_lock_detect.sv
svr_lock_bump.sv
svr_lock_cn0.sv
svr_lock_sync.sv
svr_lock_search.sv
svr_lock_regs.sv
svr_lock.sv
