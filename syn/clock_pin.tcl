# ============================================================================
# clock_pin.tcl : clock port at the middle of the bottom edge
# ============================================================================
# The pin placer puts clk wherever its wires are shortest, which on a parent
# was a corner of the die. The tree then spends its first few hundred
# microns reaching the middle, so the pin is fixed there before pin placement.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
place_pin -pin_name clk -layer $::env(IO_PLACER_V) -location [list $middle 0] -force_to_die_boundary
