# Static timing of a synthesized netlist: setup at the slow corner (WC) and hold at
# the fast corner (BC). sta -exit syn/sta.tcl, with CMB_LIBS (WC), CMB_LIBS_BC,
# CMB_NETLIST, CMB_SDC and CMB_PORT_BUDGET (read by syn/sta_load.tcl), CMB_UNIT for one
# unit, and CMB_REPORT set.
source [file join [file dirname [info script]] sta_load.tcl]

proc worst_slack { corner delay } {
  set paths [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "STA: no $delay path found at corner $corner"
    exit 1
  }
  # One path per group (clk, and asynchronous for a unit's reset pins)
  set slacks [lsort -real [lmap path $paths {get_property $path slack}]]
  return [format "%.1f" [lindex $slacks 0]]
}

set setup_wc [worst_slack WC max]
set hold_bc [worst_slack BC min]
set hold_wc [worst_slack WC min]

set report [open $::env(CMB_REPORT) w]

proc section { report title } {
  puts $report ""
  puts $report "== $title"
}

section $report "Worst setup slack (ps)"
puts $report $setup_wc
section $report "Worst hold slack at the fast corner (ps)"
puts $report $hold_bc
section $report "Worst hold slack at the slow corner (ps)"
puts $report $hold_wc
section $report "Total negative setup slack (ps)"
puts $report [sta::format_time [sta::total_negative_slack_scene_cmd [sta::find_scene WC] max] 1]
close $report

# Path listings are appended by report_checks itself
sta::redirect_file_append_begin $::env(CMB_REPORT)
puts ""
puts "== Worst setup path"
report_checks -scenes WC -path_delay max -sort_by_slack -format full -fields {fanout} -digits 1
puts ""
puts "== Ten worst setup endpoints"
report_checks -scenes WC -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
puts ""
puts "== Worst hold path at the fast corner"
report_checks -scenes BC -path_delay min -sort_by_slack -format full -fields {fanout} -digits 1
sta::redirect_file_end

puts "STA: worst setup slack $setup_wc ps (WC), worst hold slack $hold_bc ps (BC)"
