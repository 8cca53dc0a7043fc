# Pin delays of cmb_axi_port from the flat netlist of a build: sta -exit syn/port_delays.tcl,
# with CMB_LIBS, CMB_LIBS_BC, CMB_NETLIST, CMB_SDC (read by syn/sta_load.tcl), CMB_CROSSINGS
# (syn/port_boundary.py), CMB_MARGIN (ps), CMB_BUILD, CMB_FRAGMENT and CMB_REPORT set.
source [file join [file dirname [info script]] sta_load.tcl]

set period [get_property [get_clocks clk] period]
set margin $::env(CMB_MARGIN)

# Figures of report_arrival or report_required at one scene, over both edges: the
# lowest and highest early (min) figure and the lowest and highest late (max) figure,
# or nothing when the pin is not timed
proc figures { command scene object } {
  sta::redirect_string_begin
  $command -scene $scene $object
  set text [sta::redirect_string_end]
  set early {}
  set late {}
  foreach {match min_figure max_figure} [regexp -all -inline {[rf] (-?[0-9.]+):(-?[0-9.]+)} $text] {
    lappend early $min_figure
    lappend late $max_figure
  }
  if { [llength $early] == 0 } {
    return {}
  }
  set early [lsort -real $early]
  set late [lsort -real $late]
  return [list [lindex $early 0] [lindex $early end] [lindex $late 0] [lindex $late end]]
}

proc find_net_checked { name } {
  set net [sta::find_net $name]
  if { $net eq "NULL" || $net eq "" } {
    puts "port_delays: net $name of the crossing table is not in the netlist"
    exit 1
  }
  return $net
}

# Pins of a net on the named cells, and the block port for @output
proc loads_of { net targets } {
  set objects {}
  foreach target $targets {
    if { $target eq "@output" } {
      lappend objects {*}[get_ports -of_objects $net]
      continue
    }
    foreach pin [get_pins -of_objects $net] {
      set pin_name [get_full_name $pin]
      if { [string range $pin_name 0 [expr {[string last / $pin_name] - 1}]] eq $target } {
        lappend objects $pin
      }
    }
  }
  return $objects
}

# Worst figure of every group: input max is the latest arrival at the driver of a net
# entering the port (slow corner), input min the earliest (fast corner). Output max is
# the period less the earliest required time at a load outside the port (slow corner),
# output min the latest hold requirement there, negated (fast corner).
set table [open $::env(CMB_CROSSINGS)]
set crossings 0
set untimed 0
while { [gets $table line] >= 0 } {
  set fields [split $line "\t"]
  lassign $fields direction port group name
  if { $group eq "rst_n" } {
    continue
  }
  incr crossings
  set net [find_net_checked $name]
  set key [list $direction $group]
  if { ![info exists count($key)] } {
    set count($key) 0
  }
  incr count($key)

  if { $direction eq "input" } {
    set objects [get_ports -quiet -of_objects $net]
    if { [llength $objects] == 0 } {
      set objects [get_pins -quiet -of_objects $net -filter "direction == output"]
    }
    if { [llength $objects] != 1 } {
      puts "port_delays: net $name has [llength $objects] drivers"
      exit 1
    }
    set late [figures report_arrival WC [lindex $objects 0]]
    set early [figures report_arrival BC [lindex $objects 0]]
    if { $late eq "" || $early eq "" } {
      incr untimed
      continue
    }
    set max_value [lindex $late 3]
    set min_value [lindex $early 0]
  } else {
    set objects [loads_of $net [lrange $fields 4 end]]
    if { [llength $objects] == 0 } {
      puts "port_delays: no load of net $name outside port $port"
      exit 1
    }
    set max_value ""
    set min_value ""
    foreach object $objects {
      set late [figures report_required WC $object]
      set early [figures report_required BC $object]
      if { $late ne "" && ($max_value eq "" || $period - [lindex $late 2] > $max_value) } {
        set max_value [expr {$period - [lindex $late 2]}]
      }
      if { $early ne "" && ($min_value eq "" || -[lindex $early 1] < $min_value) } {
        set min_value [expr {-[lindex $early 1]}]
      }
    }
    if { $max_value eq "" || $min_value eq "" } {
      incr untimed
      continue
    }
  }

  if { ![info exists worst_max($key)] || $max_value > [lindex $worst_max($key) 0] } {
    set worst_max($key) [list $max_value $name $port [lrange $fields 4 end]]
  }
  if { ![info exists worst_min($key)] || $min_value < [lindex $worst_min($key) 0] } {
    set worst_min($key) [list $min_value $name $port]
  }
}
close $table
if { $crossings == 0 } {
  puts "port_delays: no crossing in $::env(CMB_CROSSINGS)"
  exit 1
}

# Pins of the unit in each group
proc group_pins { group } {
  switch -- $group {
    port_arb_rd { return {port_arb_rd_req port_arb_rd_valid} }
    port_arb_wr { return {port_arb_wr_req port_arb_wr_valid} }
    default { return $group }
  }
}

# The AXI pins are block pins, so the flat netlist shows only the block's own rule on
# them. They keep that rule in the unit, without the margin meant for wires between units.
proc block_pin { group } {
  return [string match s_axi_* $group]
}

# A group that crosses but is never timed, or that leaves the unit no time, is a fault
# of the crossing table or the netlist, not a budget
foreach key [lsort [array names count]] {
  lassign $key direction group
  if { [block_pin $group] } {
    continue
  }
  if { ![info exists worst_max($key)] } {
    puts "port_delays: $direction group $group has $count($key) crossings and none is timed"
    exit 1
  }
  set max_value [lindex $worst_max($key) 0]
  if { $max_value < 0 || $max_value + $margin >= $period } {
    puts "port_delays: $direction group $group has a maximum delay of $max_value ps"
    exit 1
  }
}

set fragment [open $::env(CMB_FRAGMENT) w]
puts $fragment "# Generated by syn/port_delays.tcl (make port-delays-$::env(CMB_BUILD)) from the flat netlist; do not edit"
puts $fragment "# Pin delays of cmb_axi_port in ps, the worst over every port instance: direction, pins, max"
puts $fragment "# with $margin ps of margin, min. syn/constraints.sdc takes the stricter of these and syn/port_budget.txt."
set report [open $::env(CMB_REPORT) w]
puts $report [format "%-7s %-20s %6s %9s %9s  %s" direction group nets max min "worst net (port)"]
foreach key [lsort [array names count]] {
  lassign $key direction group
  if { ![info exists worst_max($key)] } {
    puts $report [format "%-7s %-20s %6d  not timed" $direction $group $count($key)]
    continue
  }
  lassign $worst_max($key) max_value max_net max_port
  lassign $worst_min($key) min_value min_net min_port
  puts $report [format "%-7s %-20s %6d %9.1f %9.1f  %s (%d), %s (%d)%s" $direction $group $count($key) \
    [expr {$max_value + 0.0}] [expr {$min_value + 0.0}] $max_net $max_port $min_net $min_port \
    [expr {[block_pin $group] ? ", block pin, rule kept" : ""}]]
  if { [block_pin $group] } {
    continue
  }
  puts $fragment [format "cmb_port_delay %-6s %-40s %7.1f %7.1f" $direction [list [group_pins $group]] \
    [expr {$max_value + $margin + 0.0}] [expr {$min_value + 0.0}]]
}
puts $report "crossings $crossings, untimed $untimed, period $period ps, margin $margin ps"
close $fragment
close $report

# Worst path across the boundary at the worst net of every group, for the record
sta::redirect_file_append_begin $::env(CMB_REPORT)
foreach key [lsort [array names worst_max]] {
  lassign $key direction group
  lassign $worst_max($key) max_value name port targets
  puts ""
  puts "== $direction $group"
  report_checks -scenes WC -path_delay max -through [loads_of [find_net_checked $name] $targets] \
    -format full -digits 1
}
sta::redirect_file_end
puts "port_delays: [array size worst_max] groups from $crossings crossings ($untimed untimed), fragment $::env(CMB_FRAGMENT)"
