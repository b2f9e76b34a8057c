yosys -import

set top svr_top
set out $::env(SYNTH_OUT)
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cells $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set units {dfe code corr ctx loop lock rsmp fft acq host}

foreach macro [glob $kit/sg13g2_sram/verilog/RM_IHPSG13_*.v] {
  if {[string first _core_ $macro] < 0} {
    read_verilog -lib -DFUNCTIONAL $macro
  }
}
read_liberty -lib $cells

# ELABORATION WITH HIERARCHY
read_slang -DSYNTHESIS -DSVR_SRAM_MACROS -F $::env(SYNTH_RTL_F) --top $top --keep-hierarchy

# UNITS AS BLACK BOXES
# read_slang names a kept module after its instance, svr_ctx$svr_top.u_ctx,
# and the unit netlists name it svr_ctx.
# The unit netlists are written after splitnets -ports, so the black boxes
# get single-bit ports too, and splitnets renames the instance connections
# in svr_top to match.
foreach unit $units {
  set module "svr_$unit\$$top.u_$unit"
  select -assert-count 1 $top/u_$unit
  select -assert-mod-count 1 =$module
  yosys rename $module svr_$unit
  chtype -set svr_$unit $top/u_$unit
  splitnets -ports svr_$unit/i:* svr_$unit/o:*
  blackbox svr_$unit
}
hierarchy -check -top $top

# GLUE SYNTHESIS AND MAPPING, AS IN synth.tcl
synth -top $top -flatten
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*}
opt -purge
yosys rename -wire
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $cells {*}$dont_use_args
opt
setundef -zero
abc -liberty $cells {*}$dont_use_args -D $::env(SYNTH_PERIOD_PS)
splitnets -ports
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
opt_clean -purge
check -assert
foreach unit $units {
  select -assert-count 1 $top/u_$unit
}
tee -o $::env(SYNTH_DIR)/glue_area.rpt stat -liberty $cells
set macro_args {}
foreach lib [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  lappend macro_args -liberty $lib
}
tee -q -o $::env(SYNTH_DIR)/stat_cells.json stat -json -liberty $cells
tee -q -o $::env(SYNTH_DIR)/stat_all.json stat -json -liberty $cells {*}$macro_args
write_verilog -noattr -noexpr -nohex $out
