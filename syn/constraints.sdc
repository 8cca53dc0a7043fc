# 333 MHz controller clock; ASAP7 works in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# A unit laid out alone has its ports driven and loaded by flops on the same clock
# tree, so port delays count from the clock at one of its own flops rather than
# from the ideal edge. While the clock is ideal this adds nothing.
set clock_reference [lindex [get_pins -of_objects \
  [get_cells -filter "ref_name =~ DFF*" [all_registers -edge_triggered]] \
  -filter "direction == input && is_clock"] 0]

# Pin delays come from syn/port_budget.txt. A unit laid out alone takes the share of
# its row on each pin between units, so that the two sides of every such net add up to
# the period. Its rst_n and por_n carry the synchronizers' outputs, which are synchronous
# to clk, so they are timed like data pins, and the layout checks recovery and removal.
proc cmb_read_budget { path } {
  set budget [dict create]
  set rows [dict create]
  set file [open $path]
  foreach raw [split [read $file] "\n"] {
    set line [regexp -inline -all {\S+} [lindex [split $raw "#"] 0]]
    switch -- [lindex $line 0] {
      period { dict set budget period [lindex $line 1] }
      block  { dict set budget [lindex $line 1] [lrange $line 2 3] }
      pin {
        lassign $line - name share bits
        set range {}
        if { [string match bits=* $bits] } {
          foreach part [split [string range $bits 5 end] ,] {
            lassign [split $part -] low high
            if { $high eq "" } {
              set high $low
            }
            lappend range $low $high
          }
        }
        dict lappend rows $name [list $range $share]
      }
    }
  }
  close $file
  dict set budget rows $rows
  return $budget
}

proc cmb_pin_delays { budget port direction } {
  set period [dict get $budget period]
  set bit -1
  if { ![regexp {^(.*)\[(\d+)\]$} $port - name bit] } {
    set name $port
  }

  # A row with bits overrides the row without
  set share ""
  set bit_share ""
  if { [dict exists $budget rows $name] } {
    foreach row [dict get $budget rows $name] {
      lassign $row range row_share
      if { [llength $range] == 0 } {
        set share $row_share
      }
      foreach {low high} $range {
        if { $bit >= $low && $bit <= $high } {
          set bit_share $row_share
        }
      }
    }
  }
  if { $bit_share ne "" } {
    set share $bit_share
  }

  if { $share eq "" } {
    lassign [dict get $budget $direction] max_share min_share
    return [list [expr {$max_share * $period}] [expr {$min_share * $period}]]
  }
  if { $direction eq "input" } {
    return [list [expr {$share * $period}] 0.0]
  }
  return [list [expr {(1.0 - $share) * $period}] 0.0]
}

if { ![info exists ::env(CMB_PORT_BUDGET)] || ![file readable $::env(CMB_PORT_BUDGET)] } {
  error "constraints.sdc: no pin budget file (CMB_PORT_BUDGET)"
}
set budget [cmb_read_budget $::env(CMB_PORT_BUDGET)]
if { [dict get $budget period] != $clk_period } {
  error "constraints.sdc: the pin budget is for a period of [dict get $budget period] ps"
}

# The whole block: its resets are asynchronous into synchronizers, and every other pin
# takes the block rule
set unit_mode [expr {[info exists ::env(CMB_UNIT)] && $::env(CMB_UNIT) ni {"" cmb_ddrc}}]
if { !$unit_mode } {
  lassign [dict get $budget input] input_max input_min
  lassign [dict get $budget output] output_max output_min
  set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n por_n}]]
  set_input_delay  -max [expr {$input_max * $clk_period}] -clock clk -reference_pin $clock_reference $data_inputs
  set_input_delay  -min [expr {$input_min * $clk_period}] -clock clk -reference_pin $clock_reference $data_inputs
  set_output_delay -max [expr {$output_max * $clk_period}] -clock clk -reference_pin $clock_reference [all_outputs]
  set_output_delay -min [expr {$output_min * $clk_period}] -clock clk -reference_pin $clock_reference [all_outputs]

  # Reset release is timed in the synchronizers, not from the pins
  set_false_path -from [get_ports {rst_n por_n}]
}

# Every pin of a unit, grouped by its delays
if { $unit_mode } {
  set pin_delays [dict create]
  foreach direction {input output} ports [list [delete_from_list [all_inputs] [get_ports clk]] [all_outputs]] {
    set groups [dict create]
    foreach port $ports {
      set delays [cmb_pin_delays $budget [get_full_name $port] $direction]
      dict set pin_delays [get_full_name $port] $delays
      dict lappend groups $delays $port
    }
    dict for {delays group} $groups {
      lassign $delays max_delay min_delay
      set_${direction}_delay -max $max_delay -clock clk -reference_pin $clock_reference $group
      set_${direction}_delay -min $min_delay -clock clk -reference_pin $clock_reference $group
    }
  }
}

# The AXI port laid out alone in the two-channel build also takes the delays its pins
# show in the flat netlist (syn/port_delays.tcl), because its 512-bit paths to the
# subchannels cross unit boundaries. Each pin keeps the stricter of the two figures.
if { [info exists ::env(CMB_PORT_DELAYS)] && $::env(CMB_PORT_DELAYS) ne "" } {
  proc cmb_port_delay { direction pins max_delay min_delay } {
    set reference [uplevel 1 {set clock_reference}]
    set ports {}
    foreach pattern $pins {
      set found [get_ports -quiet $pattern]
      if { [llength $found] == 0 } {
        error "cmb_port_delay: no pin $pattern"
      }
      lappend ports {*}$found
    }
    foreach port $ports {
      lassign [dict get [uplevel 1 {set pin_delays}] [get_full_name $port]] table_max table_min
      set_${direction}_delay -max [expr {max($max_delay, $table_max)}] -clock clk \
        -reference_pin $reference $port
      set_${direction}_delay -min [expr {min($min_delay, $table_min)}] -clock clk \
        -reference_pin $reference $port
    }
  }
  source $::env(CMB_PORT_DELAYS)
}

