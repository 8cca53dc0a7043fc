# Canonicalize hook of make synth-unit: keep one elaborated instance of CMB_UNIT as the top
set unit $::env(CMB_UNIT)
if { $unit eq $::env(DESIGN_NAME) } {
  return
}
set matches [lsort [tee -q -s result.string select -list-mod "${unit}\$*"]]
if { [llength $matches] == 0 } {
  error "synth-unit: no instance of $unit in cmb_ddrc"
}

# The unit is elaborated inside the whole build, so its parameters are those of its
# first instance. The top is renamed to DESIGN_NAME because the flow's later steps
# look the design up by that name.
set instance [lindex $matches 0]
puts "synth-unit: $unit from [string range $instance [expr {[string length $unit] + 1}] end]"
hierarchy -top $instance
yosys rename $instance $::env(DESIGN_NAME)
