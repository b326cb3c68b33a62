# Constraints from the clock tree on

# Time the reset input again, now that placement has buffered it
unset_path_exceptions -from [get_ports rst_n]
set ::sta_recovery_removal_checks_enabled 1
puts "pnr: reset input timed for recovery and removal"
