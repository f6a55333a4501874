# ============================================================================
# sta.tcl : slow-corner timing of one synthesized unit
# ============================================================================
# ----------------------------------------------------------------------------
# Lane leaves
# ----------------------------------------------------------------------------
# A unit holds its lanes as black boxes. LEAF_VIEW=model reads each leaf as
# the timing model and abstract written when the leaf was timed, which keeps
# the large units within the machine. LEAF_VIEW=netlist links the leaf
# netlists instead, one copy per lane. A leaf the unit does not hold may be
# missing, and one it holds and is missing stops the link.
set leaf_view  [expr {[info exists ::env(LEAF_VIEW)] ? $::env(LEAF_VIEW) : "model"}]
set leaf_dirs  [expr {[info exists ::env(LEAF_DIRS)] ? $::env(LEAF_DIRS) : {}}]
set leaf_sizes [dict create]
set leaf_found [dict create]
foreach dir $leaf_dirs {
  set name [file tail [file dirname $dir]]
  if {[file exists $dir/$name.size]} {
    set size [open $dir/$name.size r]
    dict set leaf_sizes $name [split [string trim [read $size]]]
    dict set leaf_found $name $dir
    close $size
  }
}

# ----------------------------------------------------------------------------
# Libraries and netlist
# ----------------------------------------------------------------------------
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
if {$leaf_view eq "model"} {
  dict for {name dir} $leaf_found {
    read_liberty $dir/$name.lib
    read_lef $dir/$name.lef
  }
}

# Yosys keeps the parameters on a black-box instance, which the STA reader
# rejects, so they are stripped from a copy. Every lane leaf runs at its
# default widths.
set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v r]
set text [read $netlist]
close $netlist
regsub -all {#\(\s*(\.\w+\([^()]*\)\s*,?\s*)+\)} $text {} text
set netlist [open $::env(RESULTS_DIR)/1_2_yosys_sta.v w]
puts -nonewline $netlist $text
close $netlist
read_verilog $::env(RESULTS_DIR)/1_2_yosys_sta.v
if {$leaf_view eq "netlist"} {
  foreach dir $leaf_dirs {
    if {[file exists $dir/1_2_yosys.v]} {
      read_verilog $dir/1_2_yosys.v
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
# A modelled lane counts the cells and area of its leaf netlist
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[dict exists $leaf_sizes $name] && $leaf_view eq "model"} {
    lassign [dict get $leaf_sizes $name] leaf_cells leaf_area
    incr cells $leaf_cells
    set area [expr {$area + $leaf_area}]
  } else {
    incr cells
    set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
                             [ord::dbu_to_microns [$master getHeight]]}]
  }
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
# The worst path overall, then the worst path into each register or port
# that meets by less than the margin, named without bit indices, up to
# max_groups of them. The margin is what wire delay is expected to take
# after placement.
set max_groups 40
set margin     300
report_checks -path_delay max -group_path_count 1 -digits 1 >> $report
set groups [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max $margin] {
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

# ----------------------------------------------------------------------------
# Leaf views
# ----------------------------------------------------------------------------
# A leaf writes the timing model and abstract that the units read, from the
# buffered netlist, with its cell count and area. The abstract only needs a
# footprint and one pin per port bit, because nothing is placed.
if {[info exists ::env(LEAF_WRITE_VIEW)]} {
  set name $::env(DESIGN_NAME)
  set dir  $::env(RESULTS_DIR)
  write_timing_model -library_name $name -cell_name $name $dir/$name.lib

  set side  [expr {ceil(sqrt($area) / 0.054) * 0.054}]
  set pitch 0.144
  set terms [$block getBTerms]
  set side  [expr {max($side, ceil([llength $terms] * $pitch / 4.0) + 1.0)}]
  set lef [open $dir/$name.lef w]
  puts $lef "VERSION 5.8 ;"
  puts $lef "BUSBITCHARS \"\[\]\" ;"
  puts $lef "DIVIDERCHAR \"/\" ;"
  puts $lef "MACRO $name"
  puts $lef "  CLASS BLOCK ;"
  puts $lef "  ORIGIN 0 0 ;"
  puts $lef [format "  SIZE %.3f BY %.3f ;" $side $side]
  set index 0
  foreach term $terms {
    set edge [expr {$index % 4}]
    set step [expr {($index / 4 + 1) * $pitch}]
    switch $edge {
      0 {set x 0.0; set y $step}
      1 {set x $step; set y [expr {$side - 0.072}]}
      2 {set x [expr {$side - 0.072}]; set y $step}
      3 {set x $step; set y 0.0}
    }
    puts $lef "  PIN [$term getName]"
    puts $lef "    DIRECTION [$term getIoType] ;"
    puts $lef "    USE [expr {[$term getName] eq "clk" ? "CLOCK" : "SIGNAL"}] ;"
    puts $lef "    PORT"
    puts $lef "      LAYER M4 ;"
    puts $lef [format "        RECT %.3f %.3f %.3f %.3f ;" $x $y [expr {$x + 0.072}] [expr {$y + 0.072}]]
    puts $lef "    END"
    puts $lef "  END [$term getName]"
    incr index
  }
  puts $lef "END $name"
  puts $lef "END LIBRARY"
  close $lef

  set size [open $dir/$name.size w]
  puts $size [format "%d %.1f" $cells $area]
  close $size
}
