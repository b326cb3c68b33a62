# Constraints from the clock tree on

# Time the reset input again, now that placement has buffered it
unset_path_exceptions -from [get_ports rst_n]
set ::sta_recovery_removal_checks_enabled 1
puts "pnr: reset input timed for recovery and removal"

# Take the first register by name that captures m_rdata[0]
set reference ""
set capture_cells {}
foreach pin [get_fanout -from [get_ports {m_rdata[0]}] -endpoints_only] {
  lappend capture_cells [get_full_name [get_cells -of_objects $pin]]
}
foreach cell_name [lsort -unique $capture_cells] {
  foreach pin [get_pins -of_objects [get_cells $cell_name]] {
    if {[get_property $pin is_register_clock]} {
      set reference $pin
      break
    }
  }
  if {$reference ne ""} {
    break
  }
}
if {$reference eq ""} {
  error "pnr: no register captures m_rdata\[0\], so the port hold budgets have no reference"
}

# Count port hold budgets from the clock at that register, so that the registers outside the
# block see the built tree of each corner. A fixed latency of clk_ports fits one corner at most,
# and gives the ports hold margin at the other that does not exist. The 20 ps budget is the
# minimum port delay of the constraints.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
unset_input_delay -min -clock clk_ports $inputs
set_input_delay -min 20 -clock clk -reference_pin $reference -add_delay $inputs
unset_output_delay -min -clock clk_ports $outputs
set_output_delay -min 20 -clock clk -reference_pin $reference -add_delay $outputs
puts "pnr: port hold counted from the clock at [get_full_name $reference]"
