# ============================================================================
# sta.tcl : slow-corner timing of one synthesized unit
# ============================================================================
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

set report $::env(REPORTS_DIR)/bxm_sta.rpt
set out [open $report w]

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  incr cells
  set master [$inst getMaster]
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
                           [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out [format "cells %d" $cells]
puts $out [format "area %.1f" $area]

# High-fanout nets get the buffer trees that placement would build, so the
# slack below measures logic depth and not an unbuffered load. Wires are
# not estimated.
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design -pre_placement -buffer_gain 4.0

puts $out [format "worst_slack %.1f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]
puts $out [format "tns %.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]
close $out

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
# One path per endpoint, enough of them that report.py can group the failing
# ones by register.
report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 \
  -digits 1 >> $report
