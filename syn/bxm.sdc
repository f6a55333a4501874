# ============================================================================
# bxm.sdc : one 400 MHz clock, ASAP7 times in picoseconds
# ============================================================================
set clk_period 2500

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
source [file join $::env(BXM_SYN_DIR) port_budget.tcl]
bxm_port_budget [bxm_port_reference]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Before placement only data pins are timed. The synchronous reset is not yet
# buffered, so its fanout of many thousand flops would swamp every report.
# It is timed again after placement, once the reset tree exists.
if {[llength [get_ports -quiet rst]] > 0} {
  set_false_path -from [get_ports rst]
}
