yosys -import
source [file join [file dirname [info script]] synth_common.tcl]

set top svr_top_build
set out $::env(SYNTH_OUT)

# ELABORATION WITH HIERARCHY
read_libraries
read_slang -DSYNTHESIS -DSVR_SRAM_MACROS -F $::env(SYNTH_RTL_F) $::env(SYNTH_EXTRA) --top $top --keep-hierarchy

# UNIT BOUNDARIES
# svr_top and the units keep their own modules, so that the nets between the
# units, which the top-level testbench probes, stay in the netlist. Everything
# below a unit is flattened into it. svr_top is renamed so that a testbench
# wrapper can take its name.
yosys rename "svr_top\$$top.u_top" svr_top_small
chtype -set svr_top_small $top/u_top
setattr -mod -set keep_hierarchy 1 svr_top_small
foreach unit $units {
  set module "svr_$unit\$$top.u_top.u_$unit"
  select -assert-mod-count 1 =$module
  yosys rename $module svr_$unit
  chtype -set svr_$unit svr_top_small/u_$unit
  setattr -mod -set keep_hierarchy 1 svr_$unit
}
hierarchy -check -top $top

# GENERIC SYNTHESIS
synth -top $top -flatten -booth -extra-map +/choices/kogge-stone.v
assert_no_latches
select -assert-mod-count 12 *
opt

# MAPPING
map_cells $::env(SYNTH_PERIOD_PS) $::env(SYNTH_ABC_SCRIPT)

# Public nets are not purged, because the testbench reads the unit handshakes by name
tie_constants {}
write_area area.rpt -top $top
write_verilog -noattr -noexpr -nohex $out
