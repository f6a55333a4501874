// ============================================================================
// bxm_defs.vh : shared widths, codes and field positions
// ============================================================================
`ifndef BXM_DEFS_VH
`define BXM_DEFS_VH

// ----------------------------------------------------------------------------
// Fixed widths
// ----------------------------------------------------------------------------
`define BXM_MW              36      // residue width
`define BXM_WORD_W          64      // memory word, one coefficient
`define BXM_ECC_W           7       // SECDED check bits per residue
`define BXM_MU_W            41      // Barrett constant floor(2^76/p)
`define BXM_RED_IN_W        76      // reducer input width
`define BXM_ADDR_W          40      // card memory byte address
`define BXM_AXI_ID_W        5
`define BXM_LITE_ADDR_W     16
`define BXM_LITE_DATA_W     32
`define BXM_NOISE_W         16      // UQ10.6 log2 bound
`define BXM_NOISE_FRAC      6
`define BXM_TAG_W           16
`define BXM_STATUS_W        8
`define BXM_JOB_W           1       // in-flight job index
`define BXM_SLOT_W          3
`define BXM_NSLOTS          8
`define BXM_RINGS           4
`define BXM_LP_W            9       // physical LP index
`define BXM_MI_W            5       // modulus index in a slot
`define BXM_LOGN_CODE_W     2
`define BXM_SPAD_DEPTH      24576
`define BXM_SPAD_RD_LAT     9       // request to read data, cycles
`define BXM_SPAD_LOG_LAT    2       // read data to the error log event, cycles
`define BXM_SPAD_WORD_W     15      // word address inside a bank
`define BXM_SPAD_BANK_W     6       // bank index, largest build
`define BXM_SPAD_REQ_W      3       // scratchpad requester index

// log2 N codes
`define BXM_LOGN_4K         2'd0
`define BXM_LOGN_8K         2'd1
`define BXM_LOGN_16K        2'd2

// ----------------------------------------------------------------------------
// Opcodes (command word 0 bits 7:0)
// ----------------------------------------------------------------------------
`define BXM_OP_W            8
`define BXM_OP_ADD          8'h01
`define BXM_OP_SUB          8'h02
`define BXM_OP_PTADD        8'h03
`define BXM_OP_PTMUL        8'h04
`define BXM_OP_CTMUL        8'h05
`define BXM_OP_ROTATE       8'h06
`define BXM_OP_MODDROP      8'h07

// ----------------------------------------------------------------------------
// Status codes, lower code wins when found in the same check stage
// ----------------------------------------------------------------------------
`define BXM_ST_OK           8'h00
`define BXM_ST_SLOT         8'h01   // unloaded slot
`define BXM_ST_MALFORMED    8'h02   // bad opcode, reserved field, alignment, key overlap
`define BXM_ST_BUS          8'h03   // SLVERR or DECERR
`define BXM_ST_PARAM        8'h04   // parameter set, N, level or key kind mismatch
`define BXM_ST_LIMBS        8'h05   // limb count out of range
`define BXM_ST_GALOIS       8'h06   // even or out-of-range Galois element
`define BXM_ST_NOISE        8'h07   // exhausted noise budget
`define BXM_ST_CRC          8'h08   // body CRC mismatch
`define BXM_ST_RANGE        8'h09   // coefficient at or above its modulus
`define BXM_ST_ECC          8'h0A   // uncorrectable scratchpad error
`define BXM_ST_WATCHDOG     8'h0B
`define BXM_ST_RESET        8'h0C   // aborted by software reset
`define BXM_ST_COUNT        13

// ----------------------------------------------------------------------------
// Object header, eight little-endian 64-bit words
// ----------------------------------------------------------------------------
`define BXM_HDR_BYTES       64
`define BXM_MAGIC           32'h4F4D5842    // "BXMO"

// word 0
`define BXM_HDR_MAGIC       31:0
`define BXM_HDR_TYPE        39:32
`define BXM_HDR_PSID        47:40
`define BXM_HDR_LOGN        55:48
`define BXM_HDR_W0_RSVD     63:56
// word 1
`define BXM_HDR_LIMBS       7:0
`define BXM_HDR_LEVEL       15:8
`define BXM_HDR_W1_RSVD     31:16
`define BXM_HDR_GALOIS      63:32
// word 2
`define BXM_HDR_NOISE       15:0
`define BXM_HDR_W2_RSVD     63:16
// word 3
`define BXM_HDR_CRC         31:0
`define BXM_HDR_W3_RSVD     63:32
// word 4 is the body length in bytes, words 5 to 7 are reserved

`define BXM_OBJ_CT          8'h01
`define BXM_OBJ_PT          8'h02
`define BXM_OBJ_RLK         8'h03
`define BXM_OBJ_GLK         8'h04
`define BXM_OBJ_PARAM       8'h05

// ----------------------------------------------------------------------------
// Command, 64 bytes as eight little-endian 64-bit words
// ----------------------------------------------------------------------------
`define BXM_CMD_BYTES       64
// word 0
`define BXM_CMD_OPCODE      7:0
`define BXM_CMD_SLOT        10:8
`define BXM_CMD_BARRIER     11
`define BXM_CMD_W0_RSVD     15:12
`define BXM_CMD_TAG         31:16
`define BXM_CMD_GALOIS      63:32
// words 1 to 4 are the addresses of operand A, operand B or plaintext,
// key and result; words 5 to 7 are reserved
`define BXM_CMD_WORD_A      1
`define BXM_CMD_WORD_B      2
`define BXM_CMD_WORD_KEY    3
`define BXM_CMD_WORD_RES    4

// ----------------------------------------------------------------------------
// Completion entry, 16 bytes as two little-endian 64-bit words
// ----------------------------------------------------------------------------
`define BXM_CPL_BYTES       16
// word 0
`define BXM_CPL_TAG         15:0
`define BXM_CPL_STATUS      23:16
`define BXM_CPL_PHASE       24
`define BXM_CPL_W0_RSVD0    31:25
`define BXM_CPL_NOISE       47:32
`define BXM_CPL_W0_RSVD1    63:48
// word 1
`define BXM_CPL_T_DETECT    31:0    // dispatch to detection or to checks passed
`define BXM_CPL_T_DONE      63:32   // dispatch to completion write

// ----------------------------------------------------------------------------
// Register map, byte offsets on the AXI4-Lite slave
// ----------------------------------------------------------------------------
`define BXM_REG_ID          16'h0000
`define BXM_REG_VERSION     16'h0004
`define BXM_REG_BUILD       16'h0008
`define BXM_REG_BANK_DEPTH  16'h000C
`define BXM_REG_CTRL        16'h0010
`define BXM_REG_STATUS      16'h0014
`define BXM_REG_WATCHDOG    16'h0018
`define BXM_REG_NTT_CYCLES  16'h0020
`define BXM_REG_NTT_BUSY    16'h0024
`define BXM_REG_ECC_CORR    16'h0030
`define BXM_REG_ECC_UNCORR  16'h0034
`define BXM_REG_ERR_BASE    16'h0040    // + 4 x status code
`define BXM_REG_SLOT_INDEX  16'h0080
`define BXM_REG_SLOT_ADDR_LO 16'h0084
`define BXM_REG_SLOT_ADDR_HI 16'h0088
`define BXM_REG_SLOT_CTRL   16'h008C
`define BXM_REG_SLOT_STATUS 16'h0090
`define BXM_REG_ECC_ULOG    16'h00A0
`define BXM_REG_ECC_CLOG    16'h00A4
`define BXM_REG_RING_BASE   16'h0100    // + 0x40 x ring
`define BXM_REG_RING_STRIDE 16'h0040

// offsets inside a ring block
`define BXM_RING_BASE_LO    8'h00
`define BXM_RING_BASE_HI    8'h04
`define BXM_RING_SIZE_LOG2  8'h08
`define BXM_RING_TAIL       8'h0C
`define BXM_RING_HEAD       8'h10
`define BXM_RING_CQ_LO      8'h14
`define BXM_RING_CQ_HI      8'h18
`define BXM_RING_INT_STATUS 8'h1C
`define BXM_RING_INT_ENABLE 8'h20

`define BXM_ID_VALUE        32'h42584D31    // "BXM1"
`define BXM_VERSION_VALUE   32'h00010000
`define BXM_WATCHDOG_RESET  32'h0100_0000

// CTRL bits
`define BXM_CTRL_ENABLE     0
`define BXM_CTRL_SOFT_RESET 1
// STATUS bits
`define BXM_STATUS_JOB0     0
`define BXM_STATUS_JOB1     1
`define BXM_STATUS_SRST     2
`define BXM_STATUS_LOADING  3
// SLOT_CTRL and ring interrupt bits
`define BXM_SLOTCTRL_START  0
`define BXM_RING_INT_CPL    0
// SLOT_STATUS fields
`define BXM_SLOTST_LOADED   7:0
`define BXM_SLOTST_BUSY     8
`define BXM_SLOTST_RESULT   15:12
// ECC_ULOG and ECC_CLOG fields
`define BXM_ECCLOG_WORD     14:0
`define BXM_ECCLOG_BANK     21:16
`define BXM_ECCLOG_REQ      26:24
`define BXM_ECCLOG_JOB      27
`define BXM_ECCLOG_VALID    31

// slot load results
`define BXM_LOAD_OK         4'd0
`define BXM_LOAD_CRC        4'd1
`define BXM_LOAD_FIELD      4'd2
`define BXM_LOAD_BARRETT    4'd3
`define BXM_LOAD_BUS        4'd4
`define BXM_LOAD_HEADER     4'd5

// ----------------------------------------------------------------------------
// Parameter slot, word offsets in the parameter object body
// ----------------------------------------------------------------------------
`define BXM_SLOT_WORDS      4096
`define BXM_SLOT_AW         12
// word 0
`define BXM_SLOT_W_INFO     12'd0
`define BXM_SLOT_PSID       7:0
`define BXM_SLOT_LOGN       15:8
`define BXM_SLOT_L          23:16
`define BXM_SLOT_NB         31:24   // |B|
`define BXM_SLOT_LOG_MTILDE 39:32
// word 1
`define BXM_SLOT_W_T        12'd1   // plaintext modulus in bits 31:0

// modulus records, 32 words each
`define BXM_SLOT_MOD_BASE   12'd16
`define BXM_SLOT_MOD_STRIDE 32
`define BXM_MREC_P          0
`define BXM_MREC_MU         1
`define BXM_MREC_NINV       2
`define BXM_MREC_PSI_FWD    4       // psi^(2^k), k = 0 to 13
`define BXM_MREC_PSI_INV    18      // psi^-(2^k), k = 0 to 13
// modulus indices
`define BXM_MI_Q0           5'd0    // q_0 to q_7 at 0 to 7
`define BXM_MI_P            5'd8
`define BXM_MI_B0           5'd9    // B_0 to B_9 at 9 to 18
`define BXM_MI_MSK          5'd19
`define BXM_MI_COUNT        20
`define BXM_MI_T            5'd31   // plaintext modulus, range checks only

// per-level records, 384 words each, indexed by limb count minus one
`define BXM_SLOT_LVL_BASE   12'd1024
`define BXM_SLOT_LVL_STRIDE 384
`define BXM_LREC_NOISE_LIMIT 0      // estimate must stay below, bits 15:0
`define BXM_LREC_NOISE_K0   1       // add K1 15:0 K2 31:16, ptadd K1 47:32 K2 63:48
`define BXM_LREC_NOISE_K1   2       // ptmul, ctmul
`define BXM_LREC_NOISE_K2   3       // rotate, moddrop
`define BXM_LREC_DELTA      4       // [floor(q/t)]_{q_i}, i = 0 to 7
`define BXM_LREC_BCONV_Y    12      // [m~ (q/q_i)^-1]_{q_i}
`define BXM_LREC_BCONV_MAT  20      // [q/q_i]_{m_k}, 12 columns per row i
`define BXM_LREC_NEG_QINV_MT 116    // [-q^-1]_{m~}
`define BXM_LREC_Q_MOD_BSK  117     // [q]_{m_k}, k = 0 to 10
`define BXM_LREC_MTINV_BSK  128     // [m~^-1]_{m_k}, k = 0 to 10
`define BXM_LREC_DROP_INV   139     // [q_(l-1)^-1]_{q_i}
`define BXM_LREC_P_INV      147     // [P^-1]_{q_i}
`define BXM_LREC_SKSC_BASE  160     // scale-and-round and Shenoy-Kumaresan

// ----------------------------------------------------------------------------
// Micro-op for the datapath units (ntt, mmul, bconv, sksc, ksw, auto)
// ----------------------------------------------------------------------------
`define BXM_UOP_W           96
`define BXM_UOP_JOB         0
`define BXM_UOP_OP          4:1
`define BXM_UOP_SRC0        13:5
`define BXM_UOP_SRC1        22:14
`define BXM_UOP_DST         31:23
`define BXM_UOP_MI          36:32
`define BXM_UOP_LOGN        38:37
`define BXM_UOP_SLOT        41:39
`define BXM_UOP_LIMBS       45:42   // limb count l of the job
`define BXM_UOP_IDX         49:46   // limb index inside the level
`define BXM_UOP_COUNT       58:50   // LP count for multi-LP ops
`define BXM_UOP_AUX         90:59   // Galois element, or unit specific
`define BXM_UOP_FLAGS       95:91

// mmul ops
`define BXM_MMUL_ADD        4'd0
`define BXM_MMUL_SUB        4'd1
`define BXM_MMUL_PTADD      4'd2    // dst = src0 + Delta_i src1
`define BXM_MMUL_COPY       4'd3
`define BXM_MMUL_MUL        4'd4    // dyadic product
`define BXM_MMUL_TENSOR     4'd5
`define BXM_MMUL_KEYMAC     4'd6
// ntt ops
`define BXM_NTT_FWD         4'd0
`define BXM_NTT_INV         4'd1
`define BXM_NTT_FWD_RED     4'd2    // forward after one conditional subtract
`define BXM_NTT_FWD_LIFT    4'd3    // forward after centred lift from t

// ----------------------------------------------------------------------------
// DMA-in micro-op: header or body read, streamed to check and the scratchpad
// ----------------------------------------------------------------------------
`define BXM_DIN_W           128
`define BXM_DIN_JOB         0
`define BXM_DIN_KIND        2:1
`define BXM_DIN_BODY        4:3     // which object of the job
`define BXM_DIN_MI          9:5     // modulus for the range check
`define BXM_DIN_LP          18:10   // destination LP for body reads
`define BXM_DIN_LOGN        20:19
`define BXM_DIN_ADDR        60:21
`define BXM_DIN_BYTES       84:61   // transfer length
`define BXM_DIN_AFTER       116:85  // body bytes after this transfer
`define BXM_DIN_FIRST       117     // transfer starts the body, CRC seed ones

`define BXM_DIN_HEADER      2'd0
`define BXM_DIN_BODYLP      2'd1

// object of a job
`define BXM_BODY_A          2'd0
`define BXM_BODY_B          2'd1    // second ciphertext or plaintext
`define BXM_BODY_KEY        2'd2
`define BXM_BODY_RES        2'd3    // result, write stream

// ----------------------------------------------------------------------------
// DMA-out micro-op: scratchpad LP, header or completion write
// ----------------------------------------------------------------------------
`define BXM_DOUT_W          128
`define BXM_DOUT_JOB        0
`define BXM_DOUT_KIND       2:1
`define BXM_DOUT_LP         11:3
`define BXM_DOUT_LOGN       13:12
`define BXM_DOUT_ADDR       53:14
`define BXM_DOUT_BYTES      77:54
`define BXM_DOUT_AFTER      109:78
`define BXM_DOUT_FIRST      110
`define BXM_DOUT_FREE       111     // completion of a rejected command, no job

`define BXM_DOUT_BODYLP     2'd0
`define BXM_DOUT_HEADER     2'd1    // 64 bytes from the inline data port
`define BXM_DOUT_CPL        2'd2    // 16 bytes from the inline data port

// ----------------------------------------------------------------------------
// Scratchpad access modes
// ----------------------------------------------------------------------------
`define BXM_SPAD_ROW        1'b0    // coefficients r LANES + j
`define BXM_SPAD_STRIDE     1'b1    // coefficients (a0 + j) G + b

`endif
