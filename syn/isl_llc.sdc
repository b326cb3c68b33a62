# Isotherm LLC timing constraints

set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

# Time the ports against a virtual copy of the clock, which stands for the registers beside the
# block. Both carry a latency of 590 ps for the slice clock tree, so that port budgets count from
# the register clock before the tree is built. The built tree of the slice layout reaches its
# registers at 560 to 660 ps at WC.
set tree_latency 590
create_clock -name clk_ports -period $clk_period
set_clock_latency $tree_latency [get_clocks clk]
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# Port budgets: 30 percent of the cycle outside the block, 20 ps minimum. From the clock tree
# on, the slice layout counts the minimum delays from the built tree at each corner
# (syn/tree_constraints.tcl), because no fixed latency fits both corners.
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_ports $port_inputs
set_input_delay -min 20 -clock clk_ports $port_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_ports [all_outputs]
set_output_delay -min 20 -clock clk_ports [all_outputs]

# The block's reset input goes only to the reset synchronizer, which takes it asynchronously.
# Cut it where the design holds the synchronizer (top isl_llc). A slice's rst_n comes from the
# synchronizer's output and is timed as a data input, for recovery and removal.
if {[llength [get_cells -quiet {u_rst_sync u_rst_sync.*}]] > 0} {
  set_false_path -from [get_ports rst_n]
}

set_load 2 [all_outputs]
