# Sign-off figures per corner, run by the flow after its final report

# The flow's own report merges the corners, so each corner is asked on its own here.
# A run stopped early is reported through syn/stage_corners.tcl under the name of its stage.
set report_name 6_corners.rpt
if { [info exists ::env(CMB_CORNERS_REPORT)] } {
  set report_name $::env(CMB_CORNERS_REPORT)
}
set report [open $::env(REPORTS_DIR)/$report_name w]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set worst [sta::worst_slack -corner $corner -$check]
    set total [sta::total_negative_slack -corner $corner -$check]
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }

  # Recovery and removal on their own, from the path group of the asynchronous checks.
  # They are part of the max and min figures above as well.
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    set total 0.0
    foreach path $paths {
      set total [expr {$total + [get_property $path slack]}]
    }
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $corner]
    if { [llength $paths] == 0 } {
      puts $report "slack $corner $check none"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# Nets with two or more pins and no wire are counted as unrouted
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" && [$net getWire] ne "" } {
    incr routed_nets
  }
}
puts $report "nets signal $signal_nets routed $routed_nets"

# Area of the standard cells and of the macros, in square microns
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
set macro_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif { [$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL} } {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "cells %d area %.1f" $cells $cell_area]
puts $report [format "macros %d area %.1f" $macros $macro_area]
puts $report [format "core area %.1f utilization %.1f" $core_area \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
close $report
