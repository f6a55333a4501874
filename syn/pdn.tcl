# ============================================================================
# pdn.tcl : power grid of layout blocks and their parents
# ============================================================================
source $::env(SCRIPTS_DIR)/util.tcl

# Supply nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

set top   $::env(PDN_TOP_LAYER)
set level [string range $top 1 end]
if {$level < 5 || $level > 7} {
  error "PDN_TOP_LAYER must be M5, M6 or M7, not $top"
}

# ----------------------------------------------------------------------------
# Core grid
# ----------------------------------------------------------------------------
define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}

# Ring and straps
if {$level == 5} {
  add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} -offset {1.5} \
    -extend_to_core_ring
  add_pdn_connect -grid {top} -layers {M4 M5}
} else {
  # M6 and M7 take only widths of 0.032 plus a multiple of 0.128 um
  set ring_width  [dict create M5 0.504 M6 0.544 M7 0.544]
  set ring_layers [list M[expr {$level - 1}] $top]
  set ring_widths [list [dict get $ring_width [lindex $ring_layers 0]] [dict get $ring_width $top]]
  add_pdn_ring -grid {top} -layers $ring_layers -widths $ring_widths -spacings {0.096} \
    -core_offset {0.504}
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} -offset {1.50} \
    -extend_to_core_ring
  for {set strap 6} {$strap <= $level} {incr strap} {
    add_pdn_stripe -grid {top} -layer M$strap -width {0.288} -spacing {0.096} -pitch {4.32} \
      -offset {1.504} -extend_to_core_ring
    add_pdn_connect -grid {top} -layers [list M[expr {$strap - 1}] M$strap]
  }
}

# ----------------------------------------------------------------------------
# Macro grids
# ----------------------------------------------------------------------------
# Macros are grouped by their highest supply pin layer (M4 for the RAMs, M5
# for a leaf or block, M6 for a block that places blocks) and each group is
# joined from the strap layer above it. A macro whose pins reach the top
# strap layer cannot be joined, so the run stops.
set groups [dict create]
foreach inst [find_macros] {
  set master [$inst getMaster]
  set pin_level 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_level [expr {max($pin_level, [[$box getTechLayer] getRoutingLevel])}]
      }
    }
  }
  if {$pin_level < 4 || $pin_level >= $level} {
    error "macro [$master getName] has supply pins on M$pin_level, which $top straps cannot join"
  }
  dict lappend groups $pin_level [$master getName]
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
dict for {pin_level masters} $groups {
  define_pdn_grid -macro -cells [lsort -unique $masters] -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name macros_M$pin_level
  add_pdn_connect -grid macros_M$pin_level -layers [list M$pin_level M[expr {$pin_level + 1}]]
}
