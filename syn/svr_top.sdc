# Whole block, for make synth FULL=1.
# The clock, and the budget of the block's own ports, are those of the unit
# runs: svr.sdc applied to svr_top constrains only its real ports. Ports
# between units get no budget here, because their paths are timed through.
source [file join [file dirname [info script]] svr.sdc]

# RESET
# The synchronized reset has no buffer tree before placement either, so its
# paths into the units are left to the layout run, as rst_n is in svr.sdc.
set_false_path -through [get_nets rst_sync_n]
