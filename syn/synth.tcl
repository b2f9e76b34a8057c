yosys -import
source [file join [file dirname [info script]] synth_common.tcl]

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# ELABORATION
read_libraries
set extra {}
if {[info exists ::env(SYNTH_EXTRA)]} {
  set extra $::env(SYNTH_EXTRA)
}
read_slang -DSYNTHESIS -DSVR_SRAM_MACROS -F $::env(SYNTH_RTL_F) {*}$extra --top $top
hierarchy -check -top $top

# GENERIC SYNTHESIS
# Carries are built as Kogge-Stone trees and multipliers as Booth arrays,
# because the default ripple carry costs several nanoseconds on wide adders.
# A unit of many large instances (SYNTH_HIER) is mapped module by module and flattened
# after mapping, because ABC takes hours on the sixteen correlator engines as one network.
set hier [info exists ::env(SYNTH_HIER)]
if {$hier} {
  synth -top $top -booth -extra-map +/choices/kogge-stone.v
} else {
  synth -top $top -flatten -booth -extra-map +/choices/kogge-stone.v
}
assert_no_latches
opt -purge

# Registers take the names of their outputs, so reports can be read
yosys rename -wire

# MAPPING
map_cells $::env(SYNTH_PERIOD_PS) $::env(SYNTH_ABC_SCRIPT)
if {$hier} {
  flatten
  opt_clean -purge
}

# The unit netlists get single-bit ports to match the black boxes of synth_top.tcl
splitnets -ports
tie_constants -purge
write_area area.rpt
write_verilog -noattr -noexpr -nohex $out
