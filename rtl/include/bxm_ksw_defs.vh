// ============================================================================
// bxm_ksw_defs.vh : key-switch micro-op codes and fields
// ============================================================================
`ifndef BXM_KSW_DEFS_VH
`define BXM_KSW_DEFS_VH

// ----------------------------------------------------------------------------
// Operations
// ----------------------------------------------------------------------------
`define BXM_KSW_KSTREAM     4'd0    // key rows of target limb IDX to bxm_mmul
`define BXM_KSW_MODDOWN     4'd1    // mod-down by P
`define BXM_KSW_MODDOWN_ADD 4'd2    // mod-down by P plus the joined term
`define BXM_KSW_MODDROP     4'd3    // mod-down by q_(l-1)

// ----------------------------------------------------------------------------
// Key stream fields
// ----------------------------------------------------------------------------
// IDX is the target limb (0 for P, 1 to l for q_0 to q_(l-1)), LIMBS is l,
// SRC0 is the first digit LP. The key header address is split over the
// auxiliary field and the flags.
`define BXM_KSW_KEY_LO      31:0    // aux, key header address bits 37:6
`define BXM_KSW_KEY_HI      1:0     // flags, key header address bits 39:38

// ----------------------------------------------------------------------------
// Mod-down fields
// ----------------------------------------------------------------------------
// SRC0 is the q_i row (accumulator, or limb i for a drop), MI and IDX are i,
// LIMBS is l. MODDOWN_ADD takes the joined term from SRC1, MODDROP takes
// limb l - 1 from SRC1, and both mod-downs take the P accumulator from aux.
`define BXM_KSW_AUX_PLP     8:0

`endif
