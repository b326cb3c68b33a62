# Slice layout sign-off figures

# The flow sources this file inside a procedure, so shared state is global by name
set ::signoff_summary [open $::env(REPORTS_DIR)/signoff.txt w]
set ::signoff_failures {}

# Print one line to the log and the summary
proc signoff_line {text} {
  puts "pnr: $text"
  puts $::signoff_summary $text
}

# Record a check that is not met, or could not be made
proc signoff_fail {text} {
  lappend ::signoff_failures $text
  signoff_line "FAIL $text"
}

# Find the worst path of one kind, as a slack and an endpoint, or nothing
proc worst_path {delay corner args} {
  set worst {}
  foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 {*}$args] {
    set slack [get_property $path slack]
    if {[llength $worst] == 0 || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [get_property $path endpoint]]]
    }
  }
  return $worst
}

# Check and print one worst path
proc check_path {label delay corner args} {
  set worst [worst_path $delay $corner {*}$args]
  if {[llength $worst] == 0} {
    signoff_fail "$label: no timed path"
    return
  }
  signoff_line [format "%s slack %.1f ps (%s)" $label {*}$worst]
  if {[lindex $worst 0] < 0} {
    signoff_fail "$label: negative slack"
  }
}

# Recovery and removal must be timed
if {!$::sta_recovery_removal_checks_enabled} {
  signoff_fail "recovery and removal checks are off"
}

# Time each corner for setup and hold
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    if {![string is double -strict $slack]} {
      signoff_fail "corner $corner $kind slack unreadable: $slack"
      continue
    }
    signoff_line [format "corner %s %s slack %.1f ps" $corner $kind $slack]
    if {$slack < 0} {
      signoff_fail "corner $corner $kind slack negative"
    }
  }
}

# Time port hold, and reset recovery and removal, at each corner
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach corner $::env(CORNERS) {
  check_path "corner $corner input hold" min $corner -from $data_inputs
  check_path "corner $corner output hold" min $corner -to [all_outputs]
  check_path "corner $corner reset recovery" max $corner -from [get_ports rst_n]
  check_path "corner $corner reset removal" min $corner -from [get_ports rst_n]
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
signoff_line "routed signal nets $routed, unrouted $unrouted"
if {$routed == 0 || $unrouted > 0} {
  signoff_fail "signal nets not all routed"
}

# Take the router's violation count from its report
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
  signoff_line "router DRC violations $violations"
  if {$violations > 0} {
    signoff_fail "router DRC violations"
  }
} else {
  signoff_fail "router DRC violations unknown: no report $drc_report"
}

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

# Close with the verdict, which make pnr reads from the last line
if {[llength $::signoff_failures] == 0} {
  signoff_line "sign-off met"
} else {
  signoff_line "sign-off failed: [llength $::signoff_failures] checks"
}
close $::signoff_summary
