# Die of a unit laid out alone, sized for its pins as well as its cells

# A unit cut out of the block has one pin for every wire that crosses its boundary,
# so its core is the larger of the square that holds its cells and macros at
# CORE_UTILIZATION and the square whose edges give each pin three slots on the pin
# layers. The flow takes either a utilization or a die, so the utilization is dropped.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]

set instance_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set instance_area [expr {$instance_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set utilization_side [expr {sqrt($instance_area / ($::env(CORE_UTILIZATION) / 100.0))}]

# Slots at two tracks per pin on every pin layer. The placer's IO_PLACER_H and
# IO_PLACER_V are not set in this step, so the layers come in as CMB_PIN_LAYERS.
set pins [llength [$block getBTerms]]
set slots_per_micron 0.0
foreach layer $::env(CMB_PIN_LAYERS) {
  set pitch [expr {double([[$tech findLayer $layer] getPitch]) / $dbu}]
  set slots_per_micron [expr {$slots_per_micron + 2.0 / (2.0 * $pitch)}]
}
set pin_side [expr {3.0 * $pins / $slots_per_micron}]

set margin 1.0
if { [info exists ::env(CORE_MARGIN)] } {
  set margin $::env(CORE_MARGIN)
}
set side [expr {ceil(max($utilization_side, $pin_side))}]
set ::env(CORE_AREA) [list $margin $margin [expr {$margin + $side}] [expr {$margin + $side}]]
set ::env(DIE_AREA) [list 0 0 [expr {2 * $margin + $side}] [expr {2 * $margin + $side}]]
unset ::env(CORE_UTILIZATION)
puts [format "unit floorplan: %d pins, %.0f um2 of instances, side %.1f um for cells, %.1f um for pins, core %s" \
  $pins $instance_area $utilization_side $pin_side $::env(CORE_AREA)]
