yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set period_ps $::env(SYNTH_PERIOD_PS)
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cells $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# SRAM MACROS AS BLACK BOXES
foreach macro [glob $kit/sg13g2_sram/verilog/RM_IHPSG13_*.v] {
  if {[string first _core_ $macro] < 0} {
    read_verilog -lib -DFUNCTIONAL $macro
  }
}
read_liberty -lib $cells

# ELABORATION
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
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*}
opt -purge

# Registers take the names of their outputs, so reports can be read
yosys rename -wire

# MAPPING
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $cells {*}$dont_use_args
opt
setundef -zero

set constraints $::env(SYNTH_DIR)/abc.constr
set handle [open $constraints w]
puts $handle "set_driving_cell sg13g2_buf_4"
puts $handle "set_load 6.0"
close $handle
abc -script $::env(SYNTH_ABC_SCRIPT) -liberty $cells {*}$dont_use_args -constr $constraints -D $period_ps
if {$hier} {
  flatten
  opt_clean -purge
}

# The unit netlists get single-bit ports to match the black boxes of synth_top.tcl.
# The gate-level netlist keeps its buses, so that the testbench connects by name.
if {![info exists ::env(SYNTH_BUS_PORTS)]} {
  splitnets -ports
}
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
opt_clean -purge
check -assert
tee -o $::env(SYNTH_DIR)/area.rpt stat -liberty $cells

# AREA FIGURES
# The macros have no area in the cell library, so a second count with their own
# libraries gives the macro area as the difference.
set macro_args {}
foreach lib [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  lappend macro_args -liberty $lib
}
tee -q -o $::env(SYNTH_DIR)/stat_cells.json stat -json -liberty $cells
tee -q -o $::env(SYNTH_DIR)/stat_all.json stat -json -liberty $cells {*}$macro_args
write_verilog -noattr -noexpr -nohex $out
