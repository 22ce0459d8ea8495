# Sourced before the floorplan is made. The flow sizes the core from the
# cell area at CORE_UTILIZATION, which leaves a unit with many more ports
# than cells (the plane port) too little edge for its pins and the reset
# synchronizer too small a core to place its two flops. Such a unit gets a
# larger square core instead, with its pins filling at most half of the pin
# placer's positions and each side at least 20 um. Every other unit keeps
# the flow's own sizing.
set bsq_block [ord::get_db_block]
set bsq_dbu [$bsq_block getDbUnitsPerMicron]
set bsq_area 0.0
foreach inst [$bsq_block getInsts] {
  set master [$inst getMaster]
  set bsq_area [expr {$bsq_area + double([$master getWidth]) * [$master getHeight] / $bsq_dbu / $bsq_dbu}]
}
set bsq_pins [llength [$bsq_block getBTerms]]

# The pin placer keeps two tracks between pins, which gives about 9.6
# positions per micron of the die's edge on M4 and M5
set bsq_side_cells [expr {sqrt($bsq_area * 100.0 / $::env(CORE_UTILIZATION))}]
set bsq_side_pins [expr {2.0 * $bsq_pins / 9.6 / 4.0 - 2.0 * $::env(CORE_MARGIN)}]
set bsq_side [expr {max($bsq_side_pins, 20.0)}]
if {$::env(CORE_ASPECT_RATIO) == 1 && $bsq_side > $bsq_side_cells} {
  set bsq_margin $::env(CORE_MARGIN)
  set bsq_edge [expr {$bsq_side + 2 * $bsq_margin}]
  puts "Core of $bsq_side um a side for $bsq_pins ports and $bsq_area um2 of instances"
  unset ::env(CORE_UTILIZATION)
  set ::env(DIE_AREA) "0 0 $bsq_edge $bsq_edge"
  set ::env(CORE_AREA) "$bsq_margin $bsq_margin [expr {$bsq_edge - $bsq_margin}] [expr {$bsq_edge - $bsq_margin}]"
}
