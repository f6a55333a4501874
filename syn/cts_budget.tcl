# ============================================================================
# cts_budget.tcl : rst timed and port budget moved onto the built tree
# ============================================================================
source [file join $::env(BXM_SYN_DIR) reset_timed.tcl]
source [file join $::env(BXM_SYN_DIR) port_budget.tcl]

# The flow repairs timing right after it builds the tree, with no hook in
# between, so the repair step is wrapped. The reference flop is picked again
# on the propagated tree before hold and setup are repaired, and the delays
# follow it through routing in the SDC the step writes.
rename repair_timing_helper bxm_flow_repair_timing
proc repair_timing_helper {args} {
  bxm_port_budget [bxm_port_reference]
  puts "port budget reference $::bxm_port_reference"
  foreach corner $::env(CORNERS) {
    report_clock_latency -scenes $corner
  }
  bxm_flow_repair_timing {*}$args
}
