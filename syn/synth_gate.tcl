yosys -import

set top svr_top_build
set out $::env(SYNTH_OUT)
set period_ps $::env(SYNTH_PERIOD_PS)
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

# GENERIC SYNTHESIS, AS IN synth.tcl
synth -top $top -flatten -booth -extra-map +/choices/kogge-stone.v
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*}
select -assert-mod-count 12 *
opt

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

# Public nets are not purged, because the testbench reads the unit handshakes by name
opt_clean
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
opt_clean
check -assert
tee -o $::env(SYNTH_DIR)/area.rpt stat -liberty $cells -top $top
set macro_args {}
foreach lib [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  lappend macro_args -liberty $lib
}
tee -q -o $::env(SYNTH_DIR)/stat_cells.json stat -json -liberty $cells -top $top
tee -q -o $::env(SYNTH_DIR)/stat_all.json stat -json -liberty $cells {*}$macro_args -top $top
write_verilog -noattr -noexpr -nohex $out
