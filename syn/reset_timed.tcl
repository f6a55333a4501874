# ============================================================================
# reset_timed.tcl : time rst again once the reset tree exists
# ============================================================================
# Datapath blocks without a reset port have no exception to drop
if {[llength [get_ports -quiet rst]] > 0} {
  unset_path_exceptions -from [get_ports rst]
}
