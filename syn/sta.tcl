# ============================================================================
# sta.tcl : slow-corner timing of one synthesized unit
# ============================================================================
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}

# Unit netlist, then the lane leaves it holds as black boxes. Yosys keeps
# the parameters on a black-box instance, which the STA reader rejects, so
# they are stripped from a copy. Every lane leaf runs at its default widths.
set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v r]
set text [read $netlist]
close $netlist
regsub -all {#\(\s*(\.\w+\([^()]*\)\s*,?\s*)+\)} $text {} text
set netlist [open $::env(RESULTS_DIR)/1_2_yosys_sta.v w]
puts -nonewline $netlist $text
close $netlist
read_verilog $::env(RESULTS_DIR)/1_2_yosys_sta.v
# A leaf the unit does not hold may be missing. One it holds and is missing
# stops the link below.
if {[info exists ::env(LEAF_NETLISTS)]} {
  foreach netlist $::env(LEAF_NETLISTS) {
    if {[file exists $netlist]} {
      read_verilog $netlist
    }
  }
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

set report $::env(REPORTS_DIR)/bxm_sta.rpt
set out [open $report w]

# ----------------------------------------------------------------------------
# Size after synthesis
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

# ----------------------------------------------------------------------------
# Buffering and slack
# ----------------------------------------------------------------------------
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
# The worst path overall, then the worst path into each failing register or
# port, named without bit indices, up to max_groups of them.
set max_groups 40
report_checks -path_delay max -group_path_count 1 -digits 1 >> $report
set groups [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0.0] {
  set pin [get_full_name [$path_end pin]]
  set key [regsub -all {\[[0-9]+\]|\$_.*$|/[A-Z]+[0-9]*$} $pin ""]
  if {![dict exists $groups $key] && [dict size $groups] < $max_groups} {
    dict set groups $key $pin
  }
}

# Path ends are freed by the next search, so report only after the loop
dict for {key pin} $groups {
  set to [get_pins -quiet $pin]
  if {[llength $to] == 0} {
    set to [get_ports $pin]
  }
  report_checks -path_delay max -to $to -digits 1 >> $report
}
