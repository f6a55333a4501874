# ============================================================================
# parent_floorplan.tcl : parent die sized from its macros
# ============================================================================
# Most of a parent's area is macros, each kept a halo away from the next, so
# the die is sized from the macros with their halos at PARENT_MACRO_PACKING
# and the parent's own cells at PARENT_CELL_UTILIZATION. A flat utilization
# either leaves long empty distances for the clock tree and the lane
# broadcasts or, with many small RAM macros, no room between the halos.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macro_area 0.0
set cell_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width  [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + ($width + 2 * $halo_x) * ($height + 2 * $halo_y)}]
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
  }
}

# Utilization that gives that core, as the floorplan step counts it
set core [expr {$macro_area / $::env(PARENT_MACRO_PACKING) + $cell_area / $::env(PARENT_CELL_UTILIZATION)}]
set design 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set design [expr {$design + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set ::env(CORE_UTILIZATION) [expr {floor(10000.0 * $design / $core) / 100}]
puts [format "parent_floorplan.tcl: macros with halos %.0f um2, cells %.0f um2, core %.0f um2, utilization %s" \
  $macro_area $cell_area $core $::env(CORE_UTILIZATION)]
