# ============================================================================
# port_budget.tcl : port delays against the run's own flop clock
# ============================================================================
# The flow sources its hooks inside procedures, so every name is global
set ::bxm_in_max  500
set ::bxm_in_min  50
set ::bxm_out_max 500
set ::bxm_out_min 0

# ----------------------------------------------------------------------------
# Reference flop
# ----------------------------------------------------------------------------
# Clock pin of the standard-cell flop with the median slow-corner clock
# arrival. Macro clock pins are left out, because a block's pin sits ahead of
# its own tree. Before clock tree synthesis every arrival is ideal, so the
# first pin in name order is taken. An empty result means the run has no
# flop and its ports stay on the clock port.
proc bxm_port_reference {} {
  set timed {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      set arrival [get_property $pin arrival_max_rise]
      if {$arrival eq ""} {
        set arrival 0
      }
      lappend timed [list $arrival [get_full_name $pin]]
    }
  }
  if {[llength $timed] == 0} {
    return ""
  }
  set timed [lsort -real -index 0 [lsort -index 1 $timed]]
  return [lindex $timed [expr {[llength $timed] / 2}] 1]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# A unit's ports meet other units' registers, so a fifth of the cycle is given
# to the far side in each direction. The far register is clocked as this
# run's own flops are, so every delay is taken from the reference flop's
# clock arrival, which the timer works out at each corner from the tree the
# run has at that step.
proc bxm_port_budget {reference} {
  global bxm_in_max bxm_in_min bxm_out_max bxm_out_min
  set from [expr {$reference eq "" ? {} : [list -reference_pin [get_pins $reference]]}]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  if {[llength $inputs] > 0} {
    set_input_delay -max $bxm_in_max -clock clk {*}$from $inputs
    set_input_delay -min $bxm_in_min -clock clk {*}$from $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $bxm_out_max -clock clk {*}$from $outputs
    set_output_delay -min $bxm_out_min -clock clk {*}$from $outputs
  }
  set ::bxm_port_reference $reference
}
