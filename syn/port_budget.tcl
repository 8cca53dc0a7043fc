# Connections between the laid-out units of one build, for syn/port_budget.py:
# yosys -c syn/port_budget.tcl -- <server|edge|dual> <json> <unit>...
yosys -import

lassign $argv build json_file
set units [lrange $argv 2 end]
set edge [expr {$build eq "edge"}]
set channels [expr {$build eq "dual" ? 2 : 1}]

read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -G Edge=$edge -G Channels=$channels \
  --top cmb_ddrc -f rtl/cmb_ddrc_$build.f
hierarchy -top cmb_ddrc

# Each laid-out unit stays one cell with its ports. The wrappers, synchronizers and
# glue between units are flattened into the top, where the script walks through them.
foreach unit $units {
  # A selection that matches nothing returns its warning as the result
  set found [tee -q -s result.string select -list-mod "${unit}\$*"]
  if { ![string match "${unit}\$*" [lindex $found 0]] } {
    error "port_budget: no instance of $unit in the $build build"
  }
  blackbox "${unit}\$*"
}
hierarchy -top cmb_ddrc
flatten
yosys proc
opt_clean
write_json $json_file
