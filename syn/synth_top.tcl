yosys -import
source [file join [file dirname [info script]] synth_common.tcl]

set top svr_top
set out $::env(SYNTH_OUT)

# ELABORATION WITH HIERARCHY
read_libraries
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

# GLUE SYNTHESIS AND MAPPING
# The glue is mapped without the ABC script and port constraints of the units.
synth -top $top -flatten
assert_no_latches
opt -purge
yosys rename -wire
map_cells $::env(SYNTH_PERIOD_PS)
splitnets -ports
tie_constants -purge
foreach unit $units {
  select -assert-count 1 $top/u_$unit
}
write_area glue_area.rpt
write_verilog -noattr -noexpr -nohex $out
