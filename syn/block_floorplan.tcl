# ============================================================================
# block_floorplan.tcl : block die long enough for its pins
# ============================================================================
# A block with many ports and few cells needs more pin slots on its edges
# than the die at CORE_UTILIZATION gives (PPL-0024), so the utilization is
# lowered until the edges hold every pin. The pin placer keeps two tracks
# between pins and loses about 64 slots at the corners, and the pins are
# given 25% spare slots, the share that routed cleanly in bxm_cmd_fetch.
set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set dbu   [$block getDbUnitsPerMicron]

# Pins and cell area
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# Side of a square die that holds them
# The floorplan step drops IO_PLACER_H and IO_PLACER_V, so config.mk passes
# them again in BLOCK_PIN_LAYERS.
lassign $::env(BLOCK_PIN_LAYERS) layer_h layer_v
set pitch_h [expr {double([[$tech findLayer $layer_h] getPitch]) / $dbu}]
set pitch_v [expr {double([[$tech findLayer $layer_v] getPitch]) / $dbu}]
set slots   [expr {1.25 * $pins + 64}]
set side    [expr {$slots / (1.0 / (2 * $pitch_h) + 1.0 / (2 * $pitch_v)) / 2}]
set core    [expr {$side - 2 * [lindex $::env(CORE_MARGIN) 0]}]

set utilization [expr {floor(10000.0 * $area / ($core * $core)) / 100}]
if {$utilization < $::env(CORE_UTILIZATION)} {
  puts [format "block_floorplan.tcl: %d pins need a %.1f um die, utilization %.2f instead of %s" \
    $pins $side $utilization $::env(CORE_UTILIZATION)]
  set ::env(CORE_UTILIZATION) $utilization
} else {
  puts [format "block_floorplan.tcl: %d pins fit at utilization %s" $pins $::env(CORE_UTILIZATION)]
}
