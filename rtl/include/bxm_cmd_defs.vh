// ============================================================================
// bxm_cmd_defs.vh : control core widths and scoreboard tags
// ============================================================================
`ifndef BXM_CMD_DEFS_VH
`define BXM_CMD_DEFS_VH

// ----------------------------------------------------------------------------
// Job-local LP slots and scoreboard counts
// ----------------------------------------------------------------------------
`define BXM_CMD_LLP_W 7       // local LP index inside a job region
`define BXM_CMD_CNT_W 6       // versions compare modulo 64
`define BXM_CMD_SETN_W 4      // members of an LP set
`define BXM_CMD_SETS_W 5      // stride between members

// ----------------------------------------------------------------------------
// Scoreboard tag carried by every queued micro-op
// ----------------------------------------------------------------------------
// A set is first LP, member count and stride. A stride other than one allows
// at most four members. Every member of a set has the same version.
`define BXM_SBT_W 89
`define BXM_SBT_S0V 0
`define BXM_SBT_S0LP 7:1
`define BXM_SBT_S0N 11:8
`define BXM_SBT_S0ST 16:12
`define BXM_SBT_S0W 22:17
`define BXM_SBT_S1V 23
`define BXM_SBT_S1LP 30:24
`define BXM_SBT_S1N 34:31
`define BXM_SBT_S1ST 39:35
`define BXM_SBT_S1W 45:40
`define BXM_SBT_S2V 46
`define BXM_SBT_S2LP 53:47
`define BXM_SBT_S2W 59:54
`define BXM_SBT_DV 60
`define BXM_SBT_DLP 67:61
`define BXM_SBT_DN 71:68
`define BXM_SBT_DST 76:72
`define BXM_SBT_DR 82:77
`define BXM_SBT_DW 88:83

// ----------------------------------------------------------------------------
// Program steps
// ----------------------------------------------------------------------------
`define BXM_TGT_W 3
`define BXM_TGT_NONE 3'd0
`define BXM_TGT_DIN 3'd1
`define BXM_TGT_MMUL 3'd2
`define BXM_TGT_NTT 3'd3
`define BXM_TGT_BCONV 3'd4
`define BXM_TGT_SKSC 3'd5
`define BXM_TGT_KSW 3'd6
`define BXM_TGT_AUTO 3'd7

// Auxiliary field source
`define BXM_AUX_NONE 2'd0
`define BXM_AUX_GALOIS 2'd1
`define BXM_AUX_KEY 2'd2
`define BXM_AUX_PLP 2'd3    // physical LP of source set S2

// bconv and sksc take their LP counts from the slot and the limb count
`define BXM_BCONV_MAP 4'd0
`define BXM_SKSC_SCALE 4'd0

// ----------------------------------------------------------------------------
// DMA-out micro-op classes, returned with each write response
// ----------------------------------------------------------------------------
`define BXM_WCLS_BODY 2'd0
`define BXM_WCLS_ZHDR 2'd1    // all-zero header ahead of the body
`define BXM_WCLS_HDR 2'd2
`define BXM_WCLS_CPL 2'd3

// ----------------------------------------------------------------------------
// Fetched command record
// ----------------------------------------------------------------------------
`define BXM_CMD_RING_W 2

`endif
