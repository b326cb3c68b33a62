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
  error "pnr: no register captures m_rdata\[0\], so input hold has no reference"
}

# Count input hold from the clock at that register, so that the register outside the block sees
# the built tree of each corner (about 590 ps at WC and 310 ps at BC). The fixed latency of
# clk_ports gives every input about 280 ps of hold margin at BC that does not exist. The 20 ps
# budget is the minimum input delay of the constraints.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
unset_input_delay -min -clock clk_ports $inputs
set_input_delay -min 20 -clock clk -reference_pin $reference -add_delay $inputs
puts "pnr: input hold counted from the clock at [get_full_name $reference]"
