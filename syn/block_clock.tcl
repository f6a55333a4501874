# ============================================================================
# block_clock.tcl : clock at a parent register and at the block flop it feeds
# ============================================================================
# For the worst hold path from a register of a parent into a block input,
# at each corner, the clock arrival at that register, at the block's clock
# pin, and at the block flop that captures, which is the pin arrival plus
# the block's own tree as its Liberty model gives it.

# Insertion delay of a block, from the clock tree path of its model
proc bxm_block_insertion {master corner kind} {
  foreach file $::env(${corner}_LIB_FILES) {
    if {[file tail $file] eq "${master}_${corner}.lib"} {
      set channel [open $file]
      set text [read $channel]
      close $channel
      set pattern "timing_type : ${kind}_clock_tree_path;.*?values\\(\"(\[-0-9.e\]+)\""
      if {[regexp $pattern $text -> value]} {
        return $value
      }
      error "block_clock.tcl: no ${kind}_clock_tree_path in $file"
    }
  }
  error "block_clock.tcl: no $corner model of $master"
}

set flops {}
set block_inputs {}
foreach cell [get_cells *] {
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend flops $cell
  }
  if {[lsearch -exact $::env(SYNTH_BLACKBOXES) [get_property $cell ref_name]] >= 0} {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {![get_property $pin is_clock]} {
        lappend block_inputs $pin
      }
    }
  }
}
if {[llength $block_inputs] == 0} {
  error "block_clock.tcl: no block input pins"
}

set channel [open $latency a]
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_checks -path_delay min -from $flops -to $block_inputs -corner $corner -format full_clock_expanded
  set report [sta::redirect_string_end]
  puts $channel $report
  set launch [regexp -inline -line {^\s*[-0-9.]+\s+([-0-9.]+) \^ (\S+/CLK) \(} $report]
  set capture [regexp -inline -line {^\s*[-0-9.]+\s+([-0-9.]+) \^ (\S+/clk) \((bxm_\w+)\)} $report]
  if {[llength $launch] != 3 || [llength $capture] != 4} {
    error "block_clock.tcl: no register-to-block path at $corner"
  }
  lassign $launch -> launch_at launch_pin
  lassign $capture -> pin_at pin_name master
  set insertion [bxm_block_insertion $master $corner [expr {$corner eq "BC" ? "min" : "max"}]]
  puts $channel [format "block clock %s register %s %.1f, block pin %s %.1f, block flop %.1f (insertion %.1f)" \
    $corner $launch_pin $launch_at $pin_name $pin_at [expr {$pin_at + $insertion}] $insertion]
}
close $channel
