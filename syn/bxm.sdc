# ============================================================================
# bxm.sdc : one 400 MHz clock, ASAP7 times in picoseconds
# ============================================================================
set clk_period   2500
set in_max       500
set in_min       50
set out_max      500
set out_min      0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# A unit's ports meet other units' registers, so a fifth of the cycle is given
# to the far side in each direction.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Before placement only data pins are timed. The synchronous reset is not yet
# buffered, so its fanout of many thousand flops would swamp every report.
# It is timed again after placement, once the reset tree exists.
set_false_path -from [get_ports rst]
