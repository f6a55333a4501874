# ============================================================================
# layout_summary.tcl : slack, size and routing figures of a finished run
# ============================================================================
set summary [open $::env(REPORTS_DIR)/6_layout_summary.rpt w]
set block   [ord::get_db_block]
set dbu     [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Worst slack per corner, in ps
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold  [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts $summary [format "slack %-4s setup %10.1f hold %10.1f" $corner $setup $hold]
}

# ----------------------------------------------------------------------------
# Cells, macros and area
# ----------------------------------------------------------------------------
set physical_only [find_physical_only_masters]
set cells     0
set macros    0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die       [$block getDieArea]
set die_area  [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts $summary [format "cells       %d" $cells]
puts $summary [format "macros      %d" $macros]
puts $summary [format "cell_area   %.1f" $cell_area]
puts $summary [format "die_area    %.1f" $die_area]
puts $summary [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# ----------------------------------------------------------------------------
# Signal nets without wires
# ----------------------------------------------------------------------------
# A net with a single pin needs no wire, so only nets of two or more pins
# are counted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary [format "unrouted    %d" $unrouted]

# ----------------------------------------------------------------------------
# Supply nets
# ----------------------------------------------------------------------------
# The flow itself never checks that the grid reaches every macro's supply
# pins, so each supply net is checked for shapes and pins cut off from it.
set supply_open 0
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} joined] || $joined != 1} {
    incr supply_open
  }
}
puts $summary [format "supply_open %d" $supply_open]

# ----------------------------------------------------------------------------
# Macro supply pins
# ----------------------------------------------------------------------------
source [file join $::env(BXM_SYN_DIR) supply_pins.tcl]
bxm_supply_pins $block $summary
close $summary

# ----------------------------------------------------------------------------
# Clock arrival at the flops and one port path, per corner
# ----------------------------------------------------------------------------
set latency $::env(REPORTS_DIR)/6_clock_latency.rpt
file delete $latency
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner >> $latency
}
foreach port [lrange [all_inputs -no_clocks] 0 0] {
  foreach corner $::env(CORNERS) {
    report_checks -from $port -path_delay min -corner $corner -format full_clock_expanded >> $latency
  }
}

# A parent also gives the clock at one of its registers and at the block flop
# that the register feeds (syn/block_clock.tcl)
if {[info exists ::env(SYNTH_BLACKBOXES)] && $::env(SYNTH_BLACKBOXES) ne ""} {
  source [file join $::env(BXM_SYN_DIR) block_clock.tcl]
}
