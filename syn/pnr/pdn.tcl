source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM SUPPLIES
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# SRAM GRID
# The macros bring their supplies up as Metal4 columns, so Metal5 stripes
# cross them and meet the core's TopMetal1 stripes.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -default \
  -halo {2.0 2.0}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
