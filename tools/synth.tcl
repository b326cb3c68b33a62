# Synthesis of one build

# Expand a file list into sources, include folders and defines
proc read_file_list {path} {
  global sources includes defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-f"} {
        incr i
        read_file_list [lindex $words $i]
      } elseif {[string match "+incdir+*" $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} {lappend includes $dir}
        }
      } elseif {[string match "+define+*" $word]} {
        foreach macro [split [string range $word 8 end] +] {
          if {$macro ne ""} {lappend defines $macro}
        }
      } else {
        lappend sources $word
      }
    }
  }
}

# Write one report to a file
proc report_to {file command} {
  puts "synth: writing $file"
  uplevel 1 $command > $file
}

set top $env(SYN_TOP)
set out $env(SYN_OUT)
set sources {}
set includes {}
set defines {}
file mkdir $out

# Read libraries, macros last
puts "synth: reading libraries"
read_liberty $env(SYN_LIBS)
read_liberty $env(SYN_MACRO_LIBS)
set_dont_use -quiet $env(SYN_DONT_USE)
read_lef $env(SYN_LEFS)
flow_source $env(SYN_RC)

# Read sources
foreach list $env(SYN_LISTS) {
  read_file_list $list
}
set rtl_options [list -top $top]
foreach dir $includes {lappend rtl_options -include $dir}
foreach macro $defines {lappend rtl_options -define $macro}
foreach param $env(SYN_PARAMS) {lappend rtl_options -parameter $param}
puts "synth: reading [llength $sources] sources for $top ($env(SYN_PARAMS))"
read_rtl {*}$rtl_options $sources

# Keep register polarity and name the reset for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $env(SYN_THREADS)

# Build at the constrained clock
read_sdc $env(SYN_SDC)
puts "synth: building"
synthesize -stages $out/stages

# Write netlist and reports
write_netlist $out/$top.v
report_to $out/results.txt {report_results}
report_to $out/estimate.txt {report_estimate -path_count 4}
report_to $out/cells.txt {report_cell_usage}
report_to $out/memories.txt {report_memories}
report_to $out/endpoints.txt {report_checks -path_count 200 -slack_max 0 -format end}
report_to $out/paths.txt {report_checks -path_count 20}
report_results
