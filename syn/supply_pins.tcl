# ============================================================================
# supply_pins.tcl : grid contact at every macro supply pin
# ============================================================================
# A pin is joined when a special wire of its own net on the pin's layer, or
# a special via with that layer as its bottom or top, touches one of its
# shapes. A via is taken at its outline on both of its layers.

proc bxm_supply_pins {block channel} {
  set bin [expr {10 * [$block getDbUnitsPerMicron]}]

  # Pin shapes, binned per net and layer
  set macros 0
  set pins {}
  set layers [dict create]
  array set shapes {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
      continue
    }
    set supply 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ni {POWER GROUND}} {
        continue
      }
      set supply 1
      set pin [llength $pins]
      set iterm [$inst findITerm [$mterm getName]]
      set net [$iterm getNet]
      set net_name [expr {$net eq "NULL" ? "-" : [$net getName]}]
      lappend pins [list [$inst getName] [$mterm getName] $net_name]
      if {$net eq "NULL"} {
        continue
      }
      foreach geometry [$iterm getGeometries] {
        lassign $geometry layer rect
        set layer_name [$layer getName]
        dict set layers $net_name $layer_name 1
        set box [list $pin [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]]
        for {set x [expr {[$rect xMin] / $bin}]} {$x <= [$rect xMax] / $bin} {incr x} {
          for {set y [expr {[$rect yMin] / $bin}]} {$y <= [$rect yMax] / $bin} {incr y} {
            lappend shapes($net_name,$layer_name,$x,$y) $box
          }
        }
      }
    }
    incr macros $supply
  }

  # Special wires and vias of each supply net
  set joined [dict create]
  dict for {net_name net_layers} $layers {
    foreach swire [[$block findNet $net_name] getSWires] {
      foreach sbox [$swire getWires] {
        if {[$sbox isVia]} {
          set via [$sbox getTechVia]
          if {$via eq "NULL"} {
            set via [$sbox getBlockVia]
          }
          set names [list [[$via getBottomLayer] getName] [[$via getTopLayer] getName]]
        } else {
          set names [list [[$sbox getTechLayer] getName]]
        }
        set xl [$sbox xMin]
        set yl [$sbox yMin]
        set xh [$sbox xMax]
        set yh [$sbox yMax]
        foreach name $names {
          if {![dict exists $net_layers $name]} {
            continue
          }
          for {set x [expr {$xl / $bin}]} {$x <= $xh / $bin} {incr x} {
            for {set y [expr {$yl / $bin}]} {$y <= $yh / $bin} {incr y} {
              if {![info exists shapes($net_name,$name,$x,$y)]} {
                continue
              }
              foreach box $shapes($net_name,$name,$x,$y) {
                lassign $box pin pin_xl pin_yl pin_xh pin_yh
                if {$xl <= $pin_xh && $pin_xl <= $xh && $yl <= $pin_yh && $pin_yl <= $yh} {
                  dict set joined $pin 1
                }
              }
            }
          }
        }
      }
    }
  }

  # Counts and open pins
  set open {}
  for {set pin 0} {$pin < [llength $pins]} {incr pin} {
    if {![dict exists $joined $pin]} {
      lappend open [lindex $pins $pin]
    }
  }
  puts $channel [format "supply_macros   %d" $macros]
  puts $channel [format "supply_pins     %d" [llength $pins]]
  puts $channel [format "supply_unjoined %d" [llength $open]]
  foreach pin $open {
    puts $channel [format "unjoined_pin %s %s %s" {*}$pin]
  }
  return [llength $open]
}

# ----------------------------------------------------------------------------
# One database on its own, make pnr-supply
# ----------------------------------------------------------------------------
if {[info exists ::env(BXM_SUPPLY_DB)]} {
  read_db $::env(BXM_SUPPLY_DB)
  set open_pins [bxm_supply_pins [ord::get_db_block] stdout]
  exit [expr {$open_pins > 0}]
}
