# ============================================================================
# macro_single.tcl : lone macro placed at the core centre
# ============================================================================
# The macro placer stops with MPL-0045 when a block holds a single macro,
# because it finds no balanced partition of one cluster. Such a macro is
# placed and fixed here, and the placer then skips the step. Runs with more
# macros are left to the placer.
set block  [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

if {[llength $macros] == 1} {
  set inst   [lindex $macros 0]
  set master [$inst getMaster]
  set core   [$block getCoreArea]
  set dbu    [$block getDbUnitsPerMicron]
  set x [expr {([$core xMin] + [$core xMax] - [$master getWidth]) / 2.0 / $dbu}]
  set y [expr {([$core yMin] + [$core yMax] - [$master getHeight]) / 2.0 / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
