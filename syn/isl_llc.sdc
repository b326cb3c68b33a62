# Isotherm LLC timing constraints

set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

# Time the ports against a virtual copy of the clock, which stands for the registers beside the
# block. Both carry the insertion delay of the slice clock tree (about 590 ps at the slow corner),
# so port budgets count from the register clock before and after the tree is built. Without it,
# every input needs hold buffers worth the whole tree once the clock is propagated.
set tree_latency 590
create_clock -name clk_ports -period $clk_period
set_clock_latency $tree_latency [get_clocks clk]
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# Port budgets: 30 percent of the cycle outside the block, 20 ps minimum
set port_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_ports $port_inputs
set_input_delay -min 20 -clock clk_ports $port_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_ports [all_outputs]
set_output_delay -min 20 -clock clk_ports [all_outputs]

# Reset is synchronized inside, so its input is not timed to the clock
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
