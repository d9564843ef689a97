# ASAP7 times are in picoseconds
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold is checked on one edge of one tree, where jitter cancels, so its
# uncertainty covers skew alone and is set apart from setup's.
set_clock_uncertainty -hold 20 [get_clocks clk]

# I/O CLOCK
# The flops outside the block sit on the same clock tree, so the ports are
# timed against a virtual clock whose source latency is the tree's insertion
# delay (about 140 ps in the layout runs). The same figure stands in for the
# tree as the ideal latency of clk until the tree is built, so that the port
# budgets before and after clock tree synthesis are the same third of the
# cycle.
set io_latency 140
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_latency $io_latency [get_clocks clk]
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 20 [get_clocks clk_io]

# Port budgets: a third of the cycle outside the block, each side. The
# release of rst_n comes from a flop on clk outside the block, so it takes the
# same budgets as the data inputs and is checked for recovery and removal at
# every flop with an asynchronous reset.
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_io -max [expr {$clk_period * 0.33}] $timed_inputs
set_input_delay -clock clk_io -min 20 $timed_inputs
set_output_delay -clock clk_io -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk_io -min 20 [all_outputs]

# RESET TREE
# Synthesis takes the reset net as ideal, because its tree is built by the
# layout's repair of high-fanout nets, and unbuffered the net would show one
# driver's delay into every reset pin. OpenROAD times an ideal network as it
# is, so the layout times the tree that its repair builds. rst_n has no
# driving cell for the same reason: until the port is buffered, that cell
# would drive every reset pin.
set_ideal_network [get_ports rst_n]

set data_inputs [delete_from_list $timed_inputs [get_ports rst_n]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]
