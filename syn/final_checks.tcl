# Slice layout sign-off figures

set summary [open $::env(REPORTS_DIR)/signoff.txt w]

# Print one line to the log and the summary
proc signoff_line {channel text} {
  puts "pnr: $text"
  puts $channel $text
}

# Time each corner for setup and hold
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  signoff_line $summary [format "corner %s setup slack %.1f ps hold slack %.1f ps" $corner $setup $hold]
}

# Time output hold at the slow corner with the plain 20 ps budget
# The constraints add the fast corner's shorter outer clock tree to every output hold budget.
# At the slow corner the outer tree has the full latency, so 20 ps alone is the real budget.
# This runs after the results are written, so the changed budget reaches no output file.
set_output_delay -min 20 -clock clk_ports [all_outputs]
set output_hold ""
foreach path [find_timing_paths -path_delay min -corner WC -to [all_outputs] -group_path_count 1] {
  set slack [get_property $path slack]
  if {$output_hold eq "" || $slack < $output_hold} {
    set output_hold $slack
    set output_pin [get_full_name [get_property $path endpoint]]
  }
}
if {$output_hold eq ""} {
  signoff_line $summary "corner WC output hold with a 20 ps budget: no timed output"
} else {
  signoff_line $summary [format "corner WC output hold slack %.1f ps with a 20 ps budget (%s)" \
    $output_hold $output_pin]
}

# Count signal nets with and without routing
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
signoff_line $summary "routed signal nets $routed, unrouted $unrouted"

# Take the router's violation count
# Say so when the report is missing, rather than count zero violations.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set violations 0
  set channel [open $drc_report r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "violation type:*" $line]} {
      incr violations
    }
  }
  close $channel
  signoff_line $summary "router DRC violations $violations"
} else {
  signoff_line $summary "router DRC violations unknown: no report $drc_report"
}
close $summary

# Time setup from each input port at the slow corner
# Bits of one bus are taken together, and each line gives the worst path and its endpoint.
set port_report [open $::env(REPORTS_DIR)/signoff_inputs.txt w]
set port_groups [dict create]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "rst_n"} {
    continue
  }
  regsub {\[[0-9]+\]$} $name "" base
  dict lappend port_groups $base $port
}
foreach base [lsort [dict keys $port_groups]] {
  set paths [find_timing_paths -path_delay max -corner WC -from [dict get $port_groups $base] \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "pnr: input $base no timed path"
    puts $port_report "$base none"
    continue
  }
  set path [lindex $paths 0]
  set line [format "%s %.1f %s" $base [get_property $path slack] \
    [get_full_name [get_property $path endpoint]]]
  puts "pnr: input $line"
  puts $port_report $line
}
close $port_report
