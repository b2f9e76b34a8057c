# RESET AFTER PLACEMENT
# Recovery from rst_n is timed from here on, on the buffered net. Removal is
# not: in the block the reset is launched by the synchronizer on the same
# clock tree, and a unit run launches it from an ideal clock, which would
# make every removal check short by the unit's whole clock insertion delay.
unset_path_exceptions -from [get_ports rst_n]
set_false_path -hold -from [get_ports rst_n]

source [file join [file dirname [info script]] repair.tcl]
