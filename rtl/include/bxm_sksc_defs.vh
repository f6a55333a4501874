// ============================================================================
// bxm_sksc_defs.vh : sksc program phases and constant segments
// ============================================================================
`ifndef BXM_SKSC_DEFS_VH
`define BXM_SKSC_DEFS_VH

// ----------------------------------------------------------------------------
// Program phases
// ----------------------------------------------------------------------------
// The constant block decodes the phase register to select each operand.
`define BXM_SKSC_PH_WAIT 4'd0
`define BXM_SKSC_PH_S 4'd1    // s_i of each q limb
`define BXM_SKSC_PH_DRAIN 4'd2
`define BXM_SKSC_PH_V 4'd3    // v_k sums
`define BXM_SKSC_PH_W 4'd4    // w_j and the m_sk share
`define BXM_SKSC_PH_G 4'd5    // gamma through m_sk
`define BXM_SKSC_PH_O 4'd6    // output limbs
`define BXM_SKSC_PH_FINISH 4'd7

// ----------------------------------------------------------------------------
// Constant segments, in load order
// ----------------------------------------------------------------------------
`define BXM_SKSC_SEG_INFO 4'd0
`define BXM_SKSC_SEG_QMOD 4'd1
`define BXM_SKSC_SEG_BMOD 4'd2
`define BXM_SKSC_SEG_TW 4'd3
`define BXM_SKSC_SEG_HW 4'd4
`define BXM_SKSC_SEG_MAT 4'd5
`define BXM_SKSC_SEG_QINV 4'd6
`define BXM_SKSC_SEG_TQINV 4'd7
`define BXM_SKSC_SEG_HQINV 4'd8
`define BXM_SKSC_SEG_MBINV 4'd9
`define BXM_SKSC_SEG_BINV 4'd10
`define BXM_SKSC_SEG_NMINV 4'd11
`define BXM_SKSC_SEG_MBQ 4'd12
`define BXM_SKSC_SEG_MQ 4'd13
`define BXM_SKSC_SEG_NMQ 4'd14
`define BXM_SKSC_SEG_END 4'd15

`endif
