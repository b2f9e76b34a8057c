# 98.208 MHz, three clocks per complex sample
create_clock -name clk -period 10.182 [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# UNIT BOUNDARY BUDGET
# A unit's ports face registers or short logic in the neighbouring unit, so
# each side is given 3 ns of the cycle.
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 3.0 -clock clk $inputs
set_input_delay -min 0.5 -clock clk $inputs
set_output_delay -max 3.0 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $inputs
set_load 0.01 [all_outputs]

# RESET
# The reset comes from the synchronizer and has no buffer tree before
# placement, so its recovery paths are left to the layout run.
set_false_path -from [get_ports rst_n]
