# Static timing of a synthesized netlist at the slow corner:
# sta -exit syn/sta.tcl, with CMB_LIBS, CMB_NETLIST, CMB_SDC and CMB_REPORT set
foreach lib $::env(CMB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CMB_NETLIST)
link_design cmb_ddrc
read_sdc $::env(CMB_SDC)

# Before placement the reset tree is not buffered, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

set report [open $::env(CMB_REPORT) w]

proc section { report title } {
  puts $report ""
  puts $report "== $title"
}

set paths [find_timing_paths -path_delay max -group_path_count 1]
if { [llength $paths] == 0 } {
  puts "STA: no setup path found"
  exit 1
}
set worst [sta::format_time [sta::worst_slack_cmd max] 1]

section $report "Worst setup slack (ps)"
puts $report $worst
section $report "Worst hold slack (ps)"
puts $report [sta::format_time [sta::worst_slack_cmd min] 1]
section $report "Total negative setup slack (ps)"
puts $report [sta::format_time [sta::total_negative_slack_cmd max] 1]
close $report

# Path listings are appended by report_checks itself
sta::redirect_file_append_begin $::env(CMB_REPORT)
puts ""
puts "== Worst setup path"
report_checks -path_delay max -format full -fields {fanout} -digits 1
puts ""
puts "== Ten worst setup endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
puts ""
puts "== Worst hold path"
report_checks -path_delay min -format full -digits 1
sta::redirect_file_end

puts "STA: worst setup slack $worst ps"
