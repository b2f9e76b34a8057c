# 98.208 MHz, three clocks per complex sample
create_clock -name clk -period 10.182 [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# UNIT BOUNDARY BUDGET
# The ports face registers or short logic in the neighbouring unit, so each
# side is given 3 ns of the cycle. The reset port has the same budget.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 3.0 -clock clk $inputs
set_input_delay -min 0.5 -clock clk $inputs
set_output_delay -max 3.0 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $inputs
set_load 0.01 [all_outputs]

# RESET BEFORE PLACEMENT
# The reset net has no buffer tree until placement repairs it, so only data
# pins are timed up to then. cts.tcl narrows this exception before clock tree
# synthesis.
set_false_path -from [get_ports rst_n]
