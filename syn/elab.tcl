set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# SRAM macros as black boxes
foreach macro [glob $sram/RM_IHPSG13_?P_*x*_c*.v] {
  yosys read_verilog -lib -DFUNCTIONAL $macro
}

yosys read_slang -DSYNTHESIS -DSVR_SRAM_MACROS -F rtl/svr.f --top svr_top
yosys hierarchy -check -top svr_top
yosys proc
yosys opt_clean

# No latch, loop, undriven or multiply driven net
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*
yosys check -assert
