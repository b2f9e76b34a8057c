[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DINDUCTION --top svr_loop_queue_formal rtl/svr_pkg.sv rtl/common/svr_fifo.sv rtl/loop/svr_loop_pkg.sv rtl/loop/svr_loop_queue.sv svr_loop_queue_formal.sv
prep -top svr_loop_queue_formal

[files]
rtl ../../rtl
svr_loop_queue_formal.sv
