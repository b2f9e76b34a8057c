[tasks]
prove

[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top svr_corr_formal rtl/svr_pkg.sv rtl/common/svr_fifo.sv -F rtl/corr/svr_corr.f svr_corr_formal.sv
prep -top svr_corr_formal

[files]
rtl ../../rtl
svr_corr_formal.sv
