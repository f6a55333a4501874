// ============================================================================
// bxm_cmd_defs.vh : control core widths and scoreboard tags
// ============================================================================
`ifndef BXM_CMD_DEFS_VH
`define BXM_CMD_DEFS_VH

// ----------------------------------------------------------------------------
// Job-local LP slots and scoreboard counts
// ----------------------------------------------------------------------------
`define BXM_CMD_LLP_W 7       // local LP index inside a job region
`define BXM_CMD_LLPS 128
`define BXM_CMD_CNT_W 6       // versions compare modulo 64

// Scoreboard tag carried by every queued micro-op
`define BXM_SBT_W 48
`define BXM_SBT_S0V 0
`define BXM_SBT_S0LP 7:1
`define BXM_SBT_S0W 13:8
`define BXM_SBT_S1V 14
`define BXM_SBT_S1LP 21:15
`define BXM_SBT_S1W 27:22
`define BXM_SBT_DV 28
`define BXM_SBT_DLP 35:29
`define BXM_SBT_DR 41:36
`define BXM_SBT_DW 47:42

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
