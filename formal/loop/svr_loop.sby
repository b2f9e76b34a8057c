[tasks]
pipe

[options]
mode bmc
depth 67

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top svr_loop_formal rtl/svr_pkg.sv rtl/common/svr_fifo.sv rtl/common/svr_ram_2p.sv rtl/common/svr_mul.sv -F rtl/loop/svr_loop.f svr_loop_formal.sv
cutpoint w:u_loop.issue w:u_loop.issue_reseed w:u_loop.issue_channel w:u_loop.issue_select w:u_loop.issue_data w:u_loop.issue_clear w:u_loop.queue_empty w:reseed_ready
cutpoint w:u_loop.u_filter.*_o w:u_loop.u_disc.*_o
prep -top svr_loop_formal

[files]
rtl ../../rtl
svr_loop_formal.sv
