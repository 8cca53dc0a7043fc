# 333 MHz controller clock; ASAP7 works in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# A unit laid out alone has its ports driven and loaded by flops on the same clock
# tree, so port delays count from the clock at one of its own flops rather than
# from the ideal edge. While the clock is ideal this adds nothing.
set clock_reference [lindex [get_pins -of_objects \
  [get_cells -filter "ref_name =~ DFF*" [all_registers -edge_triggered]] \
  -filter "direction == input && is_clock"] 0]

# Ports other than the clock and the asynchronous resets
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n por_n}]]
set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $clock_reference $data_inputs
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $clock_reference $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $clock_reference [all_outputs]
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk -reference_pin $clock_reference [all_outputs]

# The AXI port laid out alone in the two-channel build takes the delays its pins show in
# the flat netlist (syn/port_delays.tcl), because its 512-bit paths to the subchannels
# cross unit boundaries. Pins that no path crosses keep the rule above.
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
    if { $direction eq "input" } {
      set_input_delay -max $max_delay -clock clk -reference_pin $reference $ports
      set_input_delay -min $min_delay -clock clk -reference_pin $reference $ports
    } else {
      set_output_delay -max $max_delay -clock clk -reference_pin $reference $ports
      set_output_delay -min $min_delay -clock clk -reference_pin $reference $ports
    }
  }
  source $::env(CMB_PORT_DELAYS)
}

# The resets are asynchronous into synchronizers, so they are not timed
set_false_path -from [get_ports {rst_n por_n}]

# Before placement the synchronized reset drives every flop through an unbuffered
# net, so syn/sta_load.tcl times data pins only (no recovery or removal checks)
