/* ============================================================================
 * bxm_regs.h : host register map and memory formats
 * ============================================================================ */
#ifndef BXM_REGS_H
#define BXM_REGS_H

/* Names follow the RTL include files. A plain value keeps its name, and a
 * bit range hi:lo becomes NAME_SHIFT (lo) and NAME_MASK (mask in place). */

#define BXM_FIELD_GET(value, name) (((value) & name##_MASK) >> name##_SHIFT)
#define BXM_FIELD_PUT(value, name) (((value) << name##_SHIFT) & name##_MASK)

/* ----------------------------------------------------------------------------
 * Sizes
 * ---------------------------------------------------------------------------- */
#define BXM_MW                  36
#define BXM_WORD_W              64
#define BXM_ADDR_W              40
#define BXM_NOISE_W             16
#define BXM_NOISE_FRAC          6
#define BXM_TAG_W               16
#define BXM_STATUS_W            8
#define BXM_NSLOTS              8
#define BXM_RINGS               4
#define BXM_SPAD_DEPTH          24576

/* ----------------------------------------------------------------------------
 * Opcodes, command word 0 bits 7:0
 * ---------------------------------------------------------------------------- */
#define BXM_OP_ADD              0x01u
#define BXM_OP_SUB              0x02u
#define BXM_OP_PTADD            0x03u
#define BXM_OP_PTMUL            0x04u
#define BXM_OP_CTMUL            0x05u
#define BXM_OP_ROTATE           0x06u
#define BXM_OP_MODDROP          0x07u

/* ----------------------------------------------------------------------------
 * Completion status codes
 * ---------------------------------------------------------------------------- */
#define BXM_ST_OK               0x00u
#define BXM_ST_SLOT             0x01u
#define BXM_ST_MALFORMED        0x02u
#define BXM_ST_BUS              0x03u
#define BXM_ST_PARAM            0x04u
#define BXM_ST_LIMBS            0x05u
#define BXM_ST_GALOIS           0x06u
#define BXM_ST_NOISE            0x07u
#define BXM_ST_CRC              0x08u
#define BXM_ST_RANGE            0x09u
#define BXM_ST_ECC              0x0Au
#define BXM_ST_WATCHDOG         0x0Bu
#define BXM_ST_RESET            0x0Cu
#define BXM_ST_COUNT            13

/* ----------------------------------------------------------------------------
 * Object header, eight little-endian 64-bit words
 * ---------------------------------------------------------------------------- */
#define BXM_HDR_BYTES           64
#define BXM_MAGIC               0x4F4D5842u

/* Word 0 */
#define BXM_HDR_MAGIC_SHIFT     0
#define BXM_HDR_MAGIC_MASK      0x00000000FFFFFFFFull
#define BXM_HDR_TYPE_SHIFT      32
#define BXM_HDR_TYPE_MASK       0x000000FF00000000ull
#define BXM_HDR_PSID_SHIFT      40
#define BXM_HDR_PSID_MASK       0x0000FF0000000000ull
#define BXM_HDR_LOGN_SHIFT      48
#define BXM_HDR_LOGN_MASK       0x00FF000000000000ull
#define BXM_HDR_W0_RSVD_SHIFT   56
#define BXM_HDR_W0_RSVD_MASK    0xFF00000000000000ull

/* Word 1 */
#define BXM_HDR_LIMBS_SHIFT     0
#define BXM_HDR_LIMBS_MASK      0x00000000000000FFull
#define BXM_HDR_LEVEL_SHIFT     8
#define BXM_HDR_LEVEL_MASK      0x000000000000FF00ull
#define BXM_HDR_W1_RSVD_SHIFT   16
#define BXM_HDR_W1_RSVD_MASK    0x00000000FFFF0000ull
#define BXM_HDR_GALOIS_SHIFT    32
#define BXM_HDR_GALOIS_MASK     0xFFFFFFFF00000000ull

/* Word 2 */
#define BXM_HDR_NOISE_SHIFT     0
#define BXM_HDR_NOISE_MASK      0x000000000000FFFFull
#define BXM_HDR_W2_RSVD_SHIFT   16
#define BXM_HDR_W2_RSVD_MASK    0xFFFFFFFFFFFF0000ull

/* Word 3, then the body length in bytes as word 4 */
#define BXM_HDR_CRC_SHIFT       0
#define BXM_HDR_CRC_MASK        0x00000000FFFFFFFFull
#define BXM_HDR_W3_RSVD_SHIFT   32
#define BXM_HDR_W3_RSVD_MASK    0xFFFFFFFF00000000ull

/* Object types */
#define BXM_OBJ_CT              0x01u
#define BXM_OBJ_PT              0x02u
#define BXM_OBJ_RLK             0x03u
#define BXM_OBJ_GLK             0x04u
#define BXM_OBJ_PARAM           0x05u

/* ----------------------------------------------------------------------------
 * Command, eight little-endian 64-bit words
 * ---------------------------------------------------------------------------- */
#define BXM_CMD_BYTES           64

/* Word 0 */
#define BXM_CMD_OPCODE_SHIFT    0
#define BXM_CMD_OPCODE_MASK     0x00000000000000FFull
#define BXM_CMD_SLOT_SHIFT      8
#define BXM_CMD_SLOT_MASK       0x0000000000000700ull
#define BXM_CMD_BARRIER         11
#define BXM_CMD_BARRIER_MASK    0x0000000000000800ull
#define BXM_CMD_W0_RSVD_SHIFT   12
#define BXM_CMD_W0_RSVD_MASK    0x000000000000F000ull
#define BXM_CMD_TAG_SHIFT       16
#define BXM_CMD_TAG_MASK        0x00000000FFFF0000ull
#define BXM_CMD_GALOIS_SHIFT    32
#define BXM_CMD_GALOIS_MASK     0xFFFFFFFF00000000ull

/* Address words */
#define BXM_CMD_WORD_A          1
#define BXM_CMD_WORD_B          2
#define BXM_CMD_WORD_KEY        3
#define BXM_CMD_WORD_RES        4

/* ----------------------------------------------------------------------------
 * Completion entry, two little-endian 64-bit words
 * ---------------------------------------------------------------------------- */
#define BXM_CPL_BYTES           16

/* Word 0 */
#define BXM_CPL_TAG_SHIFT       0
#define BXM_CPL_TAG_MASK        0x000000000000FFFFull
#define BXM_CPL_STATUS_SHIFT    16
#define BXM_CPL_STATUS_MASK     0x0000000000FF0000ull
#define BXM_CPL_PHASE           24
#define BXM_CPL_PHASE_MASK      0x0000000001000000ull
#define BXM_CPL_W0_RSVD0_SHIFT  25
#define BXM_CPL_W0_RSVD0_MASK   0x00000000FE000000ull
#define BXM_CPL_NOISE_SHIFT     32
#define BXM_CPL_NOISE_MASK      0x0000FFFF00000000ull
#define BXM_CPL_W0_RSVD1_SHIFT  48
#define BXM_CPL_W0_RSVD1_MASK   0xFFFF000000000000ull

/* Word 1 */
#define BXM_CPL_T_DETECT_SHIFT  0
#define BXM_CPL_T_DETECT_MASK   0x00000000FFFFFFFFull
#define BXM_CPL_T_DONE_SHIFT    32
#define BXM_CPL_T_DONE_MASK     0xFFFFFFFF00000000ull

/* ----------------------------------------------------------------------------
 * Register map, byte offsets on the AXI4-Lite slave
 * ---------------------------------------------------------------------------- */
#define BXM_REG_ID              0x0000u
#define BXM_REG_VERSION         0x0004u
#define BXM_REG_BUILD           0x0008u
#define BXM_REG_BANK_DEPTH      0x000Cu
#define BXM_REG_CTRL            0x0010u
#define BXM_REG_STATUS          0x0014u
#define BXM_REG_WATCHDOG        0x0018u
#define BXM_REG_NTT_CYCLES      0x0020u
#define BXM_REG_NTT_BUSY        0x0024u
#define BXM_REG_ECC_CORR        0x0030u
#define BXM_REG_ECC_UNCORR      0x0034u
#define BXM_REG_ERR_BASE        0x0040u
#define BXM_REG_SLOT_INDEX      0x0080u
#define BXM_REG_SLOT_ADDR_LO    0x0084u
#define BXM_REG_SLOT_ADDR_HI    0x0088u
#define BXM_REG_SLOT_CTRL       0x008Cu
#define BXM_REG_SLOT_STATUS     0x0090u
#define BXM_REG_ECC_ULOG        0x00A0u
#define BXM_REG_ECC_CLOG        0x00A4u
#define BXM_REG_RING_BASE       0x0100u
#define BXM_REG_RING_STRIDE     0x0040u

#define BXM_REG_ERR(code)       (BXM_REG_ERR_BASE + 4u * (code))
#define BXM_REG_RING(ring, reg) (BXM_REG_RING_BASE + BXM_REG_RING_STRIDE * (ring) + (reg))

/* Ring block */
#define BXM_RING_BASE_LO        0x00u
#define BXM_RING_BASE_HI        0x04u
#define BXM_RING_SIZE_LOG2      0x08u
#define BXM_RING_TAIL           0x0Cu
#define BXM_RING_HEAD           0x10u
#define BXM_RING_CQ_LO          0x14u
#define BXM_RING_CQ_HI          0x18u
#define BXM_RING_INT_STATUS     0x1Cu
#define BXM_RING_INT_ENABLE     0x20u

#define BXM_RING_IDX_W          16
#define BXM_RING_LOG2_W         4
#define BXM_RING_INT_CPL        0
#define BXM_RING_INT_CPL_MASK   0x00000001u

/* Fixed values */
#define BXM_ID_VALUE            0x42584D31u
#define BXM_VERSION_VALUE       0x00010000u
#define BXM_WATCHDOG_RESET      0x01000000u

/* BUILD */
#define BXM_BUILD_LANES_SHIFT       0
#define BXM_BUILD_LANES_MASK        0x000000FFu
#define BXM_BUILD_LOGN_MAX_SHIFT    8
#define BXM_BUILD_LOGN_MAX_MASK     0x00000F00u
#define BXM_BUILD_LMAX_SHIFT        12
#define BXM_BUILD_LMAX_MASK         0x0000F000u
#define BXM_BUILD_MAC_LANES_SHIFT   16
#define BXM_BUILD_MAC_LANES_MASK    0x00FF0000u
#define BXM_BUILD_AXI_BYTES_SHIFT   24
#define BXM_BUILD_AXI_BYTES_MASK    0xFF000000u

/* CTRL */
#define BXM_CTRL_ENABLE         0
#define BXM_CTRL_ENABLE_MASK    0x00000001u
#define BXM_CTRL_SOFT_RESET     1
#define BXM_CTRL_SOFT_RESET_MASK 0x00000002u

/* STATUS */
#define BXM_STATUS_JOB0         0
#define BXM_STATUS_JOB0_MASK    0x00000001u
#define BXM_STATUS_JOB1         1
#define BXM_STATUS_JOB1_MASK    0x00000002u
#define BXM_STATUS_SRST         2
#define BXM_STATUS_SRST_MASK    0x00000004u
#define BXM_STATUS_LOADING      3
#define BXM_STATUS_LOADING_MASK 0x00000008u

/* SLOT_CTRL and SLOT_STATUS */
#define BXM_SLOTCTRL_START      0
#define BXM_SLOTCTRL_START_MASK 0x00000001u
#define BXM_SLOTST_LOADED_SHIFT 0
#define BXM_SLOTST_LOADED_MASK  0x000000FFu
#define BXM_SLOTST_BUSY         8
#define BXM_SLOTST_BUSY_MASK    0x00000100u
#define BXM_SLOTST_RESULT_SHIFT 12
#define BXM_SLOTST_RESULT_MASK  0x0000F000u

/* Slot load results */
#define BXM_LOAD_OK             0u
#define BXM_LOAD_CRC            1u
#define BXM_LOAD_FIELD          2u
#define BXM_LOAD_BARRETT        3u
#define BXM_LOAD_BUS            4u
#define BXM_LOAD_HEADER         5u

/* ECC_ULOG and ECC_CLOG */
#define BXM_ECCLOG_WORD_SHIFT   0
#define BXM_ECCLOG_WORD_MASK    0x00007FFFu
#define BXM_ECCLOG_BANK_SHIFT   16
#define BXM_ECCLOG_BANK_MASK    0x003F0000u
#define BXM_ECCLOG_REQ_SHIFT    24
#define BXM_ECCLOG_REQ_MASK     0x07000000u
#define BXM_ECCLOG_JOB          27
#define BXM_ECCLOG_JOB_MASK     0x08000000u
#define BXM_ECCLOG_VALID        31
#define BXM_ECCLOG_VALID_MASK   0x80000000u

/* ----------------------------------------------------------------------------
 * Parameter slot, word offsets in the parameter object body
 * ---------------------------------------------------------------------------- */
#define BXM_SLOT_WORDS          4096
#define BXM_SLOT_W_INFO         0
#define BXM_SLOT_W_T            1

/* Info word */
#define BXM_SLOT_PSID_SHIFT     0
#define BXM_SLOT_PSID_MASK      0x00000000000000FFull
#define BXM_SLOT_LOGN_SHIFT     8
#define BXM_SLOT_LOGN_MASK      0x000000000000FF00ull
#define BXM_SLOT_L_SHIFT        16
#define BXM_SLOT_L_MASK         0x0000000000FF0000ull
#define BXM_SLOT_NB_SHIFT       24
#define BXM_SLOT_NB_MASK        0x00000000FF000000ull
#define BXM_SLOT_LOG_MTILDE_SHIFT 32
#define BXM_SLOT_LOG_MTILDE_MASK  0x000000FF00000000ull

/* Modulus records */
#define BXM_SLOT_MOD_BASE       16
#define BXM_SLOT_MOD_STRIDE     32
#define BXM_MREC_P              0
#define BXM_MREC_MU             1
#define BXM_MREC_NINV           2
#define BXM_MREC_PSI_FWD        4
#define BXM_MREC_PSI_INV        18

/* Modulus indices */
#define BXM_MI_Q0               0
#define BXM_MI_P                8
#define BXM_MI_B0               9
#define BXM_MI_MSK              19
#define BXM_MI_COUNT            20
#define BXM_MI_T                31

/* Per-level records, indexed by limb count minus one */
#define BXM_SLOT_LVL_BASE       1024
#define BXM_SLOT_LVL_STRIDE     384
#define BXM_LREC_NOISE_LIMIT    0
#define BXM_LREC_NOISE_K0       1
#define BXM_LREC_NOISE_K1       2
#define BXM_LREC_NOISE_K2       3
#define BXM_LREC_DELTA          4
#define BXM_LREC_BCONV_Y        12
#define BXM_LREC_BCONV_MAT      20
#define BXM_LREC_NEG_QINV_MT    116
#define BXM_LREC_Q_MOD_BSK      117
#define BXM_LREC_MTINV_BSK      128
#define BXM_LREC_DROP_INV       139
#define BXM_LREC_P_INV          147
#define BXM_LREC_SKSC_BASE      160

#define BXM_SLOT_MOD(mi, word)  (BXM_SLOT_MOD_BASE + BXM_SLOT_MOD_STRIDE * (mi) + (word))
#define BXM_SLOT_LVL(l, word)   (BXM_SLOT_LVL_BASE + BXM_SLOT_LVL_STRIDE * ((l) - 1) + (word))

#endif
