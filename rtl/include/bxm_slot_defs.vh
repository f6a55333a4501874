// ============================================================================
// bxm_slot_defs.vh : parameter slot constants past the shared layout
// ============================================================================
`ifndef BXM_SLOT_DEFS_VH
`define BXM_SLOT_DEFS_VH

// ----------------------------------------------------------------------------
// Slot field ranges checked at load
// ----------------------------------------------------------------------------
`define BXM_SLOT_LOGN_MIN       12
`define BXM_SLOT_NB_MIN         1       // |B|
`define BXM_SLOT_NB_MAX         10
`define BXM_SLOT_LOG_MT_MIN     8       // log2 m~
`define BXM_SLOT_LOG_MT_MAX     35
`define BXM_SLOT_T_MIN          2
`define BXM_MOD_MIN_EXP         35      // every modulus lies in (2^35, 2^36)

// Bsk index k: B_0 to B_9 at 0 to 9, m_sk at 10, m~ is column 11 of BCONV_MAT
`define BXM_BSK_MSK             10
`define BXM_BSK_COUNT           11
`define BXM_BCONV_COLS          12

// ----------------------------------------------------------------------------
// Per-level record, scale-and-round q to Bsk
// ----------------------------------------------------------------------------
`define BXM_LREC_SKSC_TW        160     // [t (q/q_i)^-1]_{q_i}, i = 0 to 7
`define BXM_LREC_SKSC_HW        168     // [h (q/q_i)^-1]_{q_i}, h = (q - 1)/2
`define BXM_LREC_SKSC_QINV      176     // [q^-1]_{m_k}, k = 0 to 10
`define BXM_LREC_SKSC_TQINV     187     // [t q^-1]_{m_k}
`define BXM_LREC_SKSC_HQINV     198     // [h q^-1]_{m_k}

// ----------------------------------------------------------------------------
// Per-level record, Shenoy-Kumaresan Bsk to q
// ----------------------------------------------------------------------------
`define BXM_LREC_SKSC_MBINV     209     // [(M/b_j)^-1]_{b_j}, j = 0 to 9
`define BXM_LREC_SKSC_BINV_MSK  219     // [b_j^-1]_{m_sk}
`define BXM_LREC_SKSC_NMINV_MSK 229     // [-M^-1]_{m_sk}
`define BXM_LREC_SKSC_MB_Q      230     // [M/b_j]_{q_i}, 10 columns per row i
`define BXM_LREC_SKSC_MB_COLS   10
`define BXM_LREC_SKSC_M_Q       310     // [M]_{q_i}
`define BXM_LREC_SKSC_NM_Q      318     // [-M]_{q_i}

// ----------------------------------------------------------------------------
// Per-level record, mod-down and modulus drop
// ----------------------------------------------------------------------------
`define BXM_LREC_P_MOD_Q        326     // [P]_{q_i}
`define BXM_LREC_DROP_MOD_Q     334     // [q_(l-1)]_{q_i}, i = 0 to l - 2
`define BXM_LREC_RSVD           342     // words 342 to 383 are zero

`endif
