# ============================================================================
# parasitics.tcl : wire estimates of a parent, clock on its routing layers
# ============================================================================
source [file join $::env(PLATFORM_DIR) setRC.tcl]

# The platform estimates clock wires at 51 ohm/um, more than M2 has, while
# clock nets are routed on M4 and above at 12 to 20 ohm/um. On a parent's
# die of about 580 um that put 350 to 450 ps of false skew into clock tree
# synthesis and its hold repair, so clock wires are estimated on M5.
set_wire_rc -clock -layer $::env(CLOCK_RC_LAYER)
