# Elaboration check of one build: yosys -c syn/elab.tcl -- server|edge|dual
yosys -import

set build [lindex $argv 0]
set channels 1
if {$build eq "edge"} {
  set edge 1
} elseif {$build eq "server"} {
  set edge 0
} elseif {$build eq "dual"} {
  set edge 0
  set channels 2
} else {
  error "build must be server, edge or dual"
}

read_slang -G Edge=$edge -G Channels=$channels --top cmb_ddrc -f rtl/cmb_ddrc_$build.f
hierarchy -check -top cmb_ddrc
yosys proc
opt_clean

# Any latch left by proc is a coding fault
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Undriven and multiply driven nets and combinational loops are errors
check -assert -noinit

# Reset structure at the PHY slots and DRAM reset pins, on the flattened design
source [file join [file dirname [info script]] reset_check.tcl]

log "ELAB PASS $build"
