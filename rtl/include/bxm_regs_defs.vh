// ============================================================================
// bxm_regs_defs.vh : register file widths, fields and constant clients
// ============================================================================
`ifndef BXM_REGS_DEFS_VH
`define BXM_REGS_DEFS_VH

// ----------------------------------------------------------------------------
// Rings
// ----------------------------------------------------------------------------
`define BXM_RING_IDX_W 16      // head and tail index
`define BXM_RING_LOG2_W 4       // a ring holds 2^SIZE_LOG2 commands

// ----------------------------------------------------------------------------
// BUILD register fields
// ----------------------------------------------------------------------------
`define BXM_BUILD_LANES 7:0
`define BXM_BUILD_LOGN_MAX 11:8
`define BXM_BUILD_LMAX 15:12
`define BXM_BUILD_MAC_LANES 23:16
`define BXM_BUILD_AXI_BYTES 31:24   // AXI4 data width in bytes

// ----------------------------------------------------------------------------
// Constant port clients, in arbitration order
// ----------------------------------------------------------------------------
`define BXM_CP_CHECK 0
`define BXM_CP_NTT 1
`define BXM_CP_MMUL 2
`define BXM_CP_BCONV 3
`define BXM_CP_SKSC 4
`define BXM_CP_KSW 5
`define BXM_CP_AUTO 6
`define BXM_CP_CMD 7
`define BXM_CP_COUNT 8
`define BXM_CP_ADDR_W 15
`define BXM_CP_LATENCY 4       // request taken to response, cycles

// ----------------------------------------------------------------------------
// Parameter object limits checked at slot load
// ----------------------------------------------------------------------------
`define BXM_LOGN_MIN 12
`define BXM_NB_MAX 8'd10
`define BXM_LOG_MTILDE_MIN 8'd8
`define BXM_LOG_MTILDE_MAX 8'd35

`endif
