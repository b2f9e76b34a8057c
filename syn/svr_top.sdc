# Only the block's own ports get the budget of svr.sdc. Paths between units
# are timed through.
source [file join [file dirname [info script]] svr.sdc]

# RESET
# The synchronized reset has no buffer tree before placement either, so its
# paths into the units are left to the layout run, as rst_n is in svr.sdc.
set_false_path -through [get_nets rst_sync_n]
