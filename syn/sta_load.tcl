# Both corners and the linked netlist, for syn/sta.tcl and syn/port_delays.tcl
if { ![info exists ::env(CMB_LIBS_BC)] || [llength $::env(CMB_LIBS_BC)] == 0 } {
  puts "STA: no fast-corner libraries (CMB_LIBS_BC)"
  exit 1
}

define_corners WC BC
foreach lib $::env(CMB_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(CMB_LIBS_BC) {
  read_liberty -corner BC $lib
}
read_verilog $::env(CMB_NETLIST)
link_design cmb_ddrc
read_sdc $::env(CMB_SDC)

# In the flat netlist before placement each synchronizer drives its thousands of reset
# pins through one unbuffered net, whose delay means nothing, so recovery and removal
# are left to the layout. A unit alone has its resets on pins, and they stay on.
if { ![info exists ::env(CMB_UNIT)] || $::env(CMB_UNIT) in {"" cmb_ddrc} } {
  set sta_recovery_removal_checks_enabled 0
}
