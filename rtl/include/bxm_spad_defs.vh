// ============================================================================
// bxm_spad_defs.vh : scratchpad clients and SECDED check matrix
// ============================================================================
`ifndef BXM_SPAD_DEFS_VH
`define BXM_SPAD_DEFS_VH

// ----------------------------------------------------------------------------
// Requester ports, index into the flattened port buses
// ----------------------------------------------------------------------------
`define BXM_SPAD_NREQ       8
`define BXM_SPAD_NTT        0       // fixed priority
`define BXM_SPAD_DMA_IN     1
`define BXM_SPAD_DMA_OUT    2
`define BXM_SPAD_MMUL       3
`define BXM_SPAD_BCONV      4
`define BXM_SPAD_SKSC       5
`define BXM_SPAD_KSW        6
`define BXM_SPAD_AUTO       7

`define BXM_SPAD_ROW_W      10      // req_row
`define BXM_SPAD_SCRUB_W    9       // scrub_lp, scrub_count
`define BXM_SPAD_CODE_W     43      // residue and check bits

// ----------------------------------------------------------------------------
// (43,36) Hsiao code, check bit k is the parity of data & ROWk
// ----------------------------------------------------------------------------
// Data bits 0 to 34 take the 35 weight-3 columns in lexicographic order and
// bit 35 takes the weight-5 column 7'b1111100.
`define BXM_SECDED_ROW0     36'h000007FFF
`define BXM_SECDED_ROW1     36'h001FF801F
`define BXM_SECDED_ROW2     36'h87E0781E1
`define BXM_SECDED_ROW3     36'hB8E388E22
`define BXM_SECDED_ROW4     36'hDB2C93244
`define BXM_SECDED_ROW5     36'hED5525488
`define BXM_SECDED_ROW6     36'hF69A46910

`endif
