# ============================================================================
# reset_timed.tcl : time rst again once the reset tree exists
# ============================================================================
unset_path_exceptions -from [get_ports rst]
