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

# Port budgets: 30 percent of the cycle outside the block, 20 ps minimum. From the clock tree
# on, the slice layout counts the input minimum from the built tree (syn/tree_constraints.tcl).
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_ports $port_inputs
set_input_delay -min 20 -clock clk_ports $port_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_ports [all_outputs]

# At the fast corner the tree beside the block is shorter too (about 310 ps), so the register
# that captures an output sees its edge earlier than the fixed latency says. Add the difference
# to the output hold budget, or outputs get hold buffers for a skew that does not exist.
set tree_latency_fast 310
set_output_delay -min [expr {20 + $tree_latency - $tree_latency_fast}] -clock clk_ports [all_outputs]

# The block's reset input goes only to the reset synchronizer, which takes it asynchronously.
# Cut it where the design holds the synchronizer (top isl_llc). A slice's rst_n comes from the
# synchronizer's output and is timed as a data input, for recovery and removal.
if {[llength [get_cells -quiet {u_rst_sync u_rst_sync.*}]] > 0} {
  set_false_path -from [get_ports rst_n]
}

set_load 2 [all_outputs]
