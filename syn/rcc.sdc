# ASAP7 times are in picoseconds
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a third of the cycle outside the block, each side. The reset
# takes both delays too, so that every port has a minimum and a maximum.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] $timed_inputs
set_input_delay -clock clk -min 20 $timed_inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The asynchronous reset is not timed as data. Its deassertion is
# synchronised outside the block, and the net is unbuffered before placement.
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]
