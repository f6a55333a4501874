# ============================================================================
# bxm.sdc : one 400 MHz clock, ASAP7 times in picoseconds
# ============================================================================
set clk_period   2500
set in_max       500
set in_min       50
set out_max      500
set out_min      0
set port_latency [expr {[info exists ::env(PORT_CLOCK_LATENCY)] ? $::env(PORT_CLOCK_LATENCY) : 0}]

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# Port clock
# A parent that places blocks spans about 630 um, and its own tree reaches
# its flops about a nanosecond after the clock port. A chip-level tree would
# reach the registers on the far side of its ports as late, so the port
# delays of a parent are given against clk_io, a virtual clock with that
# insertion delay as source latency (PORT_CLOCK_LATENCY in syn/config.mk).
# clk carries the same latency as an estimate until its tree is built.
if {$port_latency > 0} {
  create_clock -name clk_io -period $clk_period
  set_clock_latency -source $port_latency [get_clocks clk_io]
  set_clock_latency $port_latency [get_clocks clk]
  set port_clock clk_io
} else {
  set port_clock clk
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# A unit's ports meet other units' registers, so a fifth of the cycle is given
# to the far side in each direction.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $in_max  -clock $port_clock $data_inputs
set_input_delay  -min $in_min  -clock $port_clock $data_inputs
set_output_delay -max $out_max -clock $port_clock [all_outputs]
set_output_delay -min $out_min -clock $port_clock [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Before placement only data pins are timed. The synchronous reset is not yet
# buffered, so its fanout of many thousand flops would swamp every report.
# It is timed again after placement, once the reset tree exists.
if {[llength [get_ports -quiet rst]] > 0} {
  set_false_path -from [get_ports rst]
}
