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

# Before placement the reset tree is not buffered, so only data pins are timed
set sta_recovery_removal_checks_enabled 0
