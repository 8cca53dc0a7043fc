# Reset structure of the PHY slots and DRAM reset pins, sourced by syn/elab.tcl

# The controller reset reaches its flops at slightly different times, which RTL
# simulation never shows, so the structure that keeps phy_slot and dram_reset_n
# clean while it spreads is checked on the flat design.

proc reset_check_fail {message {objects {}}} {
  set text "RESET CHECK FAIL $::build: $message"
  if {$objects ne {}} {
    append text "\n" [join [lrange $objects 0 7] "\n"]
    if {[llength $objects] > 8} {
      append text "\n... [expr {[llength $objects] - 8}] more"
    }
  }
  error $text
}

# Objects of a selection, read back through a file because select only logs them
proc reset_check_list {args} {
  set handle [file tempfile path]
  close $handle
  tee -q -o $path select -list {*}$args
  set handle [open $path]
  set objects [split [string trim [read $handle]] "\n"]
  close $handle
  file delete $path
  return [lsearch -all -inline -not $objects {}]
}

flatten
setattr -set keep 1 w:rst_sync_n w:por_sync_n

# The frontend writes an asynchronous reset as a constant asynchronous load. Turn
# it back into a reset, give the pin flops their enable, and take every flop to
# single bits so each bit's driver can be told apart.
opt_dff -nodffe -nosdff t:\$aldff
select -set pin_flops w:dram_reset_n %a %ci1 w:* %d
opt_dff -nosdff @pin_flops
simplemap t:\$dff t:\$dffe t:\$adff t:\$adffe t:\$sdff t:\$sdffe t:\$sdffce \
  t:\$aldff t:\$aldffe t:\$dffsr t:\$dffsre
splitnets -ports -format _
opt_clean -purge

select -set controller_cleared w:rst_sync_n %a %co1:+\[R\] w:* %d
select -set por_cleared w:por_sync_n %a %co1:+\[R\] w:* %d
select -set cleared_to_0 t:\$_DFF_PN0_ t:\$_DFFE_PN0P_ t:\$_DFFE_PN0N_ %u %u
select -set unreset t:\$_DFF_P_ t:\$_DFFE_PP_ t:\$_DFFE_PN_ %u %u
if {[llength [reset_check_list @controller_cleared]] == 0} {
  reset_check_fail "no flop is cleared by the controller reset (rst_sync_n)"
}

# Slots: each bit straight from a flop, and only the valid bit reset. The valid
# bit is the top bit of each cmb_slot_t.
set num_sc [expr {2 * $channels}]
set num_slots [expr {$num_sc * 8}]
set slot_bits [llength [reset_check_list w:phy_slot_*]]
if {$slot_bits == 0 || $slot_bits % $num_slots != 0} {
  reset_check_fail "phy_slot has $slot_bits bits, not a whole number of $num_slots slots"
}
set slot_width [expr {$slot_bits / $num_slots}]
set valid_wires {}
for {set slot 0} {$slot < $num_slots} {incr slot} {
  lappend valid_wires "w:phy_slot_[expr {$slot * $slot_width + $slot_width - 1}]"
}
select -set valid_bits {*}$valid_wires
select -set field_bits w:phy_slot_* @valid_bits %d

foreach kind {valid field} {
  set bits [llength [reset_check_list @${kind}_bits]]
  select -set ${kind}_drivers @${kind}_bits %a %ci1 w:* %d
  set drivers [reset_check_list @${kind}_drivers]
  if {[llength $drivers] != $bits} {
    reset_check_fail "the $bits $kind bits of phy_slot have [llength $drivers] drivers,\
      not one flop each" $drivers
  }
}
set bad [reset_check_list @valid_drivers @cleared_to_0 %i @controller_cleared %i @valid_drivers %D]
if {$bad ne {}} {
  reset_check_fail "a phy_slot valid bit does not come straight from a flop that the\
    controller reset clears" $bad
}
set bad [reset_check_list @field_drivers @unreset %d]
if {$bad ne {}} {
  reset_check_fail "a phy_slot field bit does not come straight from a flop without reset,\
    so a spreading reset can change it" $bad
}

# DRAM reset pins: reset by por_n alone, enabled straight by one flop that rst_n
# clears to 0, and data from nothing but that flop and the pin itself
for {set channel 0} {$channel < $channels} {incr channel} {
  set pin [expr {$channels == 1 ? "dram_reset_n" : "dram_reset_n_$channel"}]
  select -set pin_flop w:$pin %a %ci1 w:* %d
  set flop [reset_check_list @pin_flop]
  if {[llength $flop] != 1 ||
      [reset_check_list @pin_flop t:\$_DFFE_PN0P_ %i @por_cleared %i] eq {}} {
    reset_check_fail "$pin does not come straight from one flop with an enable that only\
      por_sync_n clears" $flop
  }

  select -set enable_wire @pin_flop %ci1:+\[E\] @pin_flop %d
  select -set request @enable_wire %a %ci1 w:* %d
  set request [reset_check_list @request]
  if {[llength $request] != 1 ||
      [reset_check_list @request @cleared_to_0 %i @controller_cleared %i] eq {}} {
    reset_check_fail "the enable of $pin is not one flop that the controller reset clears to 0,\
      so a spreading reset can form a pin move that was never asked for" \
      [concat $request [reset_check_list @enable_wire]]
  }

  # Grow the cone through logic and aliases until it stops growing
  select -set data_cone @pin_flop %ci1:+\[D\] @pin_flop %d %a
  set size 0
  while {[llength [reset_check_list @data_cone]] != $size} {
    set size [llength [reset_check_list @data_cone]]
    select -set data_cone @data_cone %cie* %a
  }
  set bad [reset_check_list @data_cone %ci1 @data_cone %d w:* %d @pin_flop @request %u %d]
  if {$bad ne {}} {
    reset_check_fail "the data of $pin depends on state other than the pin and its request" $bad
  }
}
