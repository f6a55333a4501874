// ============================================================================
// bxm_top.v : Brixham-FHE engine top level
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_top #(
    parameter LANES      = 64,
    parameter AXI_DW     = 512,
    parameter LOGN_MAX   = 14,
    parameter LMAX       = 8,
    parameter MAC_LANES  = 64,
    parameter SPAD_DEPTH = `BXM_SPAD_DEPTH,
    parameter CMD_LPS    = 128,
    parameter UOP_DEPTH  = 4,
    parameter UOP_TRACK  = 8
) (
    input  wire                         clk,
    input  wire                         rst,
    // AXI4-Lite slave
    input  wire                         s_awvalid,
    output wire                         s_awready,
    input  wire [`BXM_LITE_ADDR_W-1:0]  s_awaddr,
    input  wire                         s_wvalid,
    output wire                         s_wready,
    input  wire [`BXM_LITE_DATA_W-1:0]  s_wdata,
    input  wire [                  3:0] s_wstrb,
    output wire                         s_bvalid,
    input  wire                         s_bready,
    output wire [                  1:0] s_bresp,
    input  wire                         s_arvalid,
    output wire                         s_arready,
    input  wire [`BXM_LITE_ADDR_W-1:0]  s_araddr,
    output wire                         s_rvalid,
    input  wire                         s_rready,
    output wire [`BXM_LITE_DATA_W-1:0]  s_rdata,
    output wire [                  1:0] s_rresp,
    // AXI4 master
    output wire                         m_awvalid,
    input  wire                         m_awready,
    output wire [  `BXM_AXI_ID_W-1:0]   m_awid,
    output wire [    `BXM_ADDR_W-1:0]   m_awaddr,
    output wire [                  7:0] m_awlen,
    output wire [                  2:0] m_awsize,
    output wire [                  1:0] m_awburst,
    output wire                         m_wvalid,
    input  wire                         m_wready,
    output wire [         AXI_DW-1:0]   m_wdata,
    output wire [       AXI_DW/8-1:0]   m_wstrb,
    output wire                         m_wlast,
    input  wire                         m_bvalid,
    output wire                         m_bready,
    input  wire [  `BXM_AXI_ID_W-1:0]   m_bid,
    input  wire [                  1:0] m_bresp,
    output wire                         m_arvalid,
    input  wire                         m_arready,
    output wire [  `BXM_AXI_ID_W-1:0]   m_arid,
    output wire [    `BXM_ADDR_W-1:0]   m_araddr,
    output wire [                  7:0] m_arlen,
    output wire [                  2:0] m_arsize,
    output wire [                  1:0] m_arburst,
    input  wire                         m_rvalid,
    output wire                         m_rready,
    input  wire [  `BXM_AXI_ID_W-1:0]   m_rid,
    input  wire [         AXI_DW-1:0]   m_rdata,
    input  wire [                  1:0] m_rresp,
    input  wire                         m_rlast,
    // Interrupts
    output wire [     `BXM_RINGS-1:0]   irq
);

  localparam NREQ    = `BXM_SPAD_NREQ;
  localparam CLIENTS = `BXM_CP_COUNT;
  localparam ROW_W   = `BXM_SPAD_ROW_W;
  localparam DATA_W  = LANES * `BXM_MW;

  // ==========================================================================
  // Engine reset
  // ==========================================================================
  // The pin reset goes to bxm_regs alone; every other unit also sees the
  // one-cycle clear that ends a software reset.
  wire soft_clear;
  wire engine_rst = rst | soft_clear;

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // Rings and control
  wire [`BXM_RINGS*`BXM_ADDR_W-1:0]     ring_base;
  wire [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2;
  wire [`BXM_RINGS*`BXM_RING_IDX_W-1:0]  ring_tail;
  wire [`BXM_RINGS*`BXM_ADDR_W-1:0]     ring_cq_base;
  wire [`BXM_RINGS*`BXM_RING_IDX_W-1:0]  ring_head;
  wire                                  enable;
  wire [31:0]                           watchdog_limit;
  wire [`BXM_NSLOTS-1:0]                slot_loaded;
  wire [`BXM_NSLOTS-1:0]                slot_block;
  wire [`BXM_NSLOTS-1:0]                slot_busy;
  wire [1:0]                            job_active;
  wire                                  cpl_valid;
  wire [1:0]                            cpl_ring;
  wire                                  err_count_valid;
  wire [`BXM_STATUS_W-1:0]              err_count_code;
  wire                                  srst_req;
  wire                                  srst_quiet;

  // Slot load client
  wire                                  sl_req_valid;
  wire                                  sl_req_ready;
  wire [`BXM_ADDR_W-1:0]                sl_req_addr;
  wire [23:0]                           sl_req_bytes;
  wire                                  sl_rsp_valid;
  wire [AXI_DW-1:0]                     sl_rsp_data;
  wire                                  sl_rsp_last;
  wire                                  sl_rsp_err;

  // Constant ports
  wire [CLIENTS-1:0]                    c_req_valid;
  wire [CLIENTS-1:0]                    c_req_ready;
  wire [CLIENTS*`BXM_CP_ADDR_W-1:0]     c_req_addr;
  wire [CLIENTS-1:0]                    c_rsp_valid;
  wire [CLIENTS*`BXM_WORD_W-1:0]        c_rsp_data;

  // Command fetch client
  wire                                  f_req_valid;
  wire                                  f_req_ready;
  wire [`BXM_ADDR_W-1:0]                f_req_addr;
  wire [23:0]                           f_req_bytes;
  wire                                  f_rsp_valid;
  wire [AXI_DW-1:0]                     f_rsp_data;
  wire                                  f_rsp_last;
  wire                                  f_rsp_err;

  // DMA queues
  wire                                  din_valid;
  wire                                  din_ready;
  wire [`BXM_DIN_W-1:0]                 din_uop;
  wire                                  din_done;
  wire                                  dout_valid;
  wire                                  dout_ready;
  wire [`BXM_DOUT_W-1:0]                dout_uop;
  wire [511:0]                          dout_data;
  wire                                  dout_done;
  wire                                  dctl_valid;
  wire                                  dctl_ready;
  wire [`BXM_DOUT_W-1:0]                dctl_uop;
  wire [511:0]                          dctl_data;
  wire                                  dctl_done;
  wire                                  dctl_err;
  wire                                  dma_err_valid;
  wire                                  dma_err_job;
  wire                                  dma_kill_ack;
  wire                                  dma_idle;

  // Ingest bus and CRC reports
  wire                                  ing_valid;
  wire [AXI_DW-1:0]                     ing_data;
  wire                                  ing_hdr;
  wire                                  ing_job;
  wire [1:0]                            ing_body;
  wire [`BXM_MI_W-1:0]                  ing_mi;
  wire                                  ing_first;
  wire                                  ing_last;
  wire                                  crc_valid;
  wire                                  crc_job;
  wire [1:0]                            crc_body;
  wire [31:0]                           crc_value;

  // Key stream
  wire                                  ks_req_valid;
  wire                                  ks_req_ready;
  wire                                  ks_req_job;
  wire [`BXM_ADDR_W-1:0]                ks_req_addr;
  wire [23:0]                           ks_req_bytes;
  wire [31:0]                           ks_req_after;
  wire                                  ks_req_first;
  wire [`BXM_MI_W-1:0]                  ks_req_mi;
  wire                                  ks_valid;
  wire                                  ks_ready;
  wire [AXI_DW-1:0]                     ks_data;
  wire                                  ks_last;

  // Checks
  wire                                  chk_start_valid;
  wire                                  chk_start_job;
  wire [`BXM_OP_W-1:0]                  chk_start_op;
  wire [`BXM_SLOT_W-1:0]                chk_start_slot;
  wire [31:0]                           chk_start_galois;
  wire                                  chk_hdr_valid;
  wire                                  chk_hdr_job;
  wire [`BXM_STATUS_W-1:0]              chk_hdr_status;
  wire [3:0]                            chk_hdr_limbs;
  wire [`BXM_LOGN_CODE_W-1:0]           chk_hdr_logn;
  wire [7:0]                            chk_hdr_level;
  wire [`BXM_NOISE_W-1:0]               chk_hdr_noise;
  wire                                  chk_err_valid;
  wire                                  chk_err_job;
  wire [`BXM_STATUS_W-1:0]              chk_err_status;
  wire                                  chk_pass_valid;
  wire                                  chk_pass_job;
  wire [31:0]                           chk_res_crc0;
  wire [31:0]                           chk_res_crc1;

  // Scratchpad ports
  wire [NREQ-1:0]                       sp_req_valid;
  wire [NREQ-1:0]                       sp_req_ready;
  wire [NREQ-1:0]                       sp_req_write;
  wire [NREQ-1:0]                       sp_req_mode;
  wire [NREQ*`BXM_JOB_W-1:0]            sp_req_job;
  wire [NREQ*`BXM_LP_W-1:0]             sp_req_lp;
  wire [NREQ*ROW_W-1:0]                 sp_req_row;
  wire [NREQ*`BXM_LOGN_CODE_W-1:0]      sp_req_logn;
  wire [NREQ*DATA_W-1:0]                sp_req_wdata;
  // The ingest port only writes, so its read strobe has no load
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NREQ-1:0]                       sp_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0]                     sp_rd_data;
  wire                                  scrub_valid;
  wire                                  scrub_ready;
  wire [`BXM_LP_W-1:0]                  scrub_lp;
  wire [`BXM_LP_W-1:0]                  scrub_count;
  wire [`BXM_LOGN_CODE_W-1:0]           scrub_logn;
  wire                                  scrub_done;
  wire                                  ecc_corr;
  wire                                  ecc_uncorr;
  wire                                  ecc_err_valid;
  wire                                  ecc_err_job;
  wire [`BXM_SPAD_BANK_W-1:0]           ecc_log_bank;
  wire [`BXM_SPAD_WORD_W-1:0]           ecc_log_word;
  wire [`BXM_SPAD_REQ_W-1:0]            ecc_log_req;
  wire [`BXM_JOB_W-1:0]                 ecc_log_job;

  // Kill bus and datapath units
  wire                                  kill_valid;
  wire                                  kill_job;
  wire                                  mmul_uop_valid;
  wire                                  mmul_uop_ready;
  wire [`BXM_UOP_W-1:0]                 mmul_uop;
  wire                                  mmul_uop_done;
  wire                                  mmul_kill_ack;
  wire                                  ntt_uop_valid;
  wire                                  ntt_uop_ready;
  wire [`BXM_UOP_W-1:0]                 ntt_uop;
  wire                                  ntt_uop_done;
  wire                                  ntt_kill_ack;
  wire                                  ntt_active;
  wire                                  ntt_fire;
  wire                                  bconv_uop_valid;
  wire                                  bconv_uop_ready;
  wire [`BXM_UOP_W-1:0]                 bconv_uop;
  wire                                  bconv_uop_done;
  wire                                  bconv_kill_ack;
  wire                                  sksc_uop_valid;
  wire                                  sksc_uop_ready;
  wire [`BXM_UOP_W-1:0]                 sksc_uop;
  wire                                  sksc_uop_done;
  wire                                  sksc_kill_ack;
  wire                                  ksw_uop_valid;
  wire                                  ksw_uop_ready;
  wire [`BXM_UOP_W-1:0]                 ksw_uop;
  wire                                  ksw_uop_done;
  wire                                  ksw_kill_ack;
  wire                                  auto_uop_valid;
  wire                                  auto_uop_ready;
  wire [`BXM_UOP_W-1:0]                 auto_uop;
  wire                                  auto_uop_done;
  wire                                  auto_kill_ack;
  wire                                  key_valid;
  wire                                  key_ready;
  wire [AXI_DW-1:0]                     key_data;

  // ==========================================================================
  // Registers, slots and interrupts
  // ==========================================================================
  bxm_regs #(
      .LANES     (LANES),
      .AXI_DW    (AXI_DW),
      .LOGN_MAX  (LOGN_MAX),
      .LMAX      (LMAX),
      .MAC_LANES (MAC_LANES),
      .SPAD_DEPTH(SPAD_DEPTH),
      .CLIENTS   (CLIENTS)
  ) u_regs (
      .clk            (clk),
      .rst            (rst),
      .s_awvalid      (s_awvalid),
      .s_awready      (s_awready),
      .s_awaddr       (s_awaddr),
      .s_wvalid       (s_wvalid),
      .s_wready       (s_wready),
      .s_wdata        (s_wdata),
      .s_wstrb        (s_wstrb),
      .s_bvalid       (s_bvalid),
      .s_bready       (s_bready),
      .s_bresp        (s_bresp),
      .s_arvalid      (s_arvalid),
      .s_arready      (s_arready),
      .s_araddr       (s_araddr),
      .s_rvalid       (s_rvalid),
      .s_rready       (s_rready),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .irq            (irq),
      .ring_base      (ring_base),
      .ring_size_log2 (ring_size_log2),
      .ring_tail      (ring_tail),
      .ring_cq_base   (ring_cq_base),
      .ring_head      (ring_head),
      .enable         (enable),
      .watchdog_limit (watchdog_limit),
      .slot_loaded    (slot_loaded),
      .slot_block     (slot_block),
      .slot_busy      (slot_busy),
      .job_busy       (job_active),
      .cpl_valid      (cpl_valid),
      .cpl_ring       (cpl_ring),
      .err_count_valid(err_count_valid),
      .err_count_code (err_count_code),
      .srst_req       (srst_req),
      .srst_quiet     (srst_quiet),
      .soft_clear     (soft_clear),
      .ntt_active     (ntt_active),
      .ntt_fire       (ntt_fire),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr),
      .ecc_log_bank   (ecc_log_bank),
      .ecc_log_word   (ecc_log_word),
      .ecc_log_req    (ecc_log_req),
      .ecc_log_job    (ecc_log_job),
      .sl_req_valid   (sl_req_valid),
      .sl_req_ready   (sl_req_ready),
      .sl_req_addr    (sl_req_addr),
      .sl_req_bytes   (sl_req_bytes),
      .sl_rsp_valid   (sl_rsp_valid),
      .sl_rsp_data    (sl_rsp_data),
      .sl_rsp_last    (sl_rsp_last),
      .sl_rsp_err     (sl_rsp_err),
      .c_req_valid    (c_req_valid),
      .c_req_ready    (c_req_ready),
      .c_req_addr     (c_req_addr),
      .c_rsp_valid    (c_rsp_valid),
      .c_rsp_data     (c_rsp_data)
  );

  // ==========================================================================
  // Command processor
  // ==========================================================================
  bxm_cmd #(
      .LANES     (LANES),
      .AXI_DW    (AXI_DW),
      .LOGN_MAX  (LOGN_MAX),
      .LMAX      (LMAX),
      .MAC_LANES (MAC_LANES),
      .SPAD_DEPTH(SPAD_DEPTH),
      .CMD_LPS   (CMD_LPS),
      .UOP_DEPTH (UOP_DEPTH),
      .UOP_TRACK (UOP_TRACK)
  ) u_cmd (
      .clk             (clk),
      .rst             (engine_rst),
      .enable          (enable),
      .ring_base       (ring_base),
      .ring_size_log2  (ring_size_log2),
      .ring_tail       (ring_tail),
      .ring_cq_base    (ring_cq_base),
      .ring_head       (ring_head),
      .watchdog_limit  (watchdog_limit),
      .cpl_valid       (cpl_valid),
      .cpl_ring        (cpl_ring),
      .err_count_valid (err_count_valid),
      .err_count_code  (err_count_code),
      .job_active      (job_active),
      .slot_block      (slot_block),
      .slot_loaded     (slot_loaded),
      .slot_busy       (slot_busy),
      .c_req_valid     (c_req_valid[`BXM_CP_CMD]),
      .c_req_ready     (c_req_ready[`BXM_CP_CMD]),
      .c_req_addr      (c_req_addr[`BXM_CP_CMD*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid     (c_rsp_valid[`BXM_CP_CMD]),
      .c_rsp_data      (c_rsp_data[`BXM_CP_CMD*`BXM_WORD_W+:`BXM_WORD_W]),
      .srst_req        (srst_req),
      .srst_quiet      (srst_quiet),
      .f_req_valid     (f_req_valid),
      .f_req_ready     (f_req_ready),
      .f_req_addr      (f_req_addr),
      .f_req_bytes     (f_req_bytes),
      .f_rsp_valid     (f_rsp_valid),
      .f_rsp_data      (f_rsp_data),
      .f_rsp_last      (f_rsp_last),
      .f_rsp_err       (f_rsp_err),
      .din_valid       (din_valid),
      .din_ready       (din_ready),
      .din_uop         (din_uop),
      .din_done        (din_done),
      .dout_valid      (dout_valid),
      .dout_ready      (dout_ready),
      .dout_uop        (dout_uop),
      .dout_data       (dout_data),
      .dout_done       (dout_done),
      .dctl_valid      (dctl_valid),
      .dctl_ready      (dctl_ready),
      .dctl_uop        (dctl_uop),
      .dctl_data       (dctl_data),
      .dctl_done       (dctl_done),
      .dctl_err        (dctl_err),
      .dma_err_valid   (dma_err_valid),
      .dma_err_job     (dma_err_job),
      .dma_kill_ack    (dma_kill_ack),
      .dma_idle        (dma_idle),
      .chk_start_valid (chk_start_valid),
      .chk_start_job   (chk_start_job),
      .chk_start_op    (chk_start_op),
      .chk_start_slot  (chk_start_slot),
      .chk_start_galois(chk_start_galois),
      .chk_hdr_valid   (chk_hdr_valid),
      .chk_hdr_job     (chk_hdr_job),
      .chk_hdr_status  (chk_hdr_status),
      .chk_hdr_limbs   (chk_hdr_limbs),
      .chk_hdr_logn    (chk_hdr_logn),
      .chk_hdr_level   (chk_hdr_level),
      .chk_hdr_noise   (chk_hdr_noise),
      .chk_err_valid   (chk_err_valid),
      .chk_err_job     (chk_err_job),
      .chk_err_status  (chk_err_status),
      .chk_pass_valid  (chk_pass_valid),
      .chk_pass_job    (chk_pass_job),
      .chk_res_crc0    (chk_res_crc0),
      .chk_res_crc1    (chk_res_crc1),
      .scrub_valid     (scrub_valid),
      .scrub_ready     (scrub_ready),
      .scrub_lp        (scrub_lp),
      .scrub_count     (scrub_count),
      .scrub_logn      (scrub_logn),
      .scrub_done      (scrub_done),
      .ecc_err_valid   (ecc_err_valid),
      .ecc_err_job     (ecc_err_job),
      .kill_valid      (kill_valid),
      .kill_job        (kill_job),
      .ntt_uop_valid   (ntt_uop_valid),
      .ntt_uop_ready   (ntt_uop_ready),
      .ntt_uop         (ntt_uop),
      .ntt_uop_done    (ntt_uop_done),
      .ntt_kill_ack    (ntt_kill_ack),
      .mmul_uop_valid  (mmul_uop_valid),
      .mmul_uop_ready  (mmul_uop_ready),
      .mmul_uop        (mmul_uop),
      .mmul_uop_done   (mmul_uop_done),
      .mmul_kill_ack   (mmul_kill_ack),
      .bconv_uop_valid (bconv_uop_valid),
      .bconv_uop_ready (bconv_uop_ready),
      .bconv_uop       (bconv_uop),
      .bconv_uop_done  (bconv_uop_done),
      .bconv_kill_ack  (bconv_kill_ack),
      .sksc_uop_valid  (sksc_uop_valid),
      .sksc_uop_ready  (sksc_uop_ready),
      .sksc_uop        (sksc_uop),
      .sksc_uop_done   (sksc_uop_done),
      .sksc_kill_ack   (sksc_kill_ack),
      .ksw_uop_valid   (ksw_uop_valid),
      .ksw_uop_ready   (ksw_uop_ready),
      .ksw_uop         (ksw_uop),
      .ksw_uop_done    (ksw_uop_done),
      .ksw_kill_ack    (ksw_kill_ack),
      .auto_uop_valid  (auto_uop_valid),
      .auto_uop_ready  (auto_uop_ready),
      .auto_uop        (auto_uop),
      .auto_uop_done   (auto_uop_done),
      .auto_kill_ack   (auto_kill_ack)
  );

  // ==========================================================================
  // AXI4 master
  // ==========================================================================
  bxm_dma #(
      .LANES   (LANES),
      .AXI_DW  (AXI_DW),
      .LOGN_MAX(LOGN_MAX),
      .LMAX    (LMAX)
  ) u_dma (
      .clk          (clk),
      .rst          (engine_rst),
      .f_req_valid  (f_req_valid),
      .f_req_ready  (f_req_ready),
      .f_req_addr   (f_req_addr),
      .f_req_bytes  (f_req_bytes),
      .f_rsp_valid  (f_rsp_valid),
      .f_rsp_data   (f_rsp_data),
      .f_rsp_last   (f_rsp_last),
      .f_rsp_err    (f_rsp_err),
      .sl_req_valid (sl_req_valid),
      .sl_req_ready (sl_req_ready),
      .sl_req_addr  (sl_req_addr),
      .sl_req_bytes (sl_req_bytes),
      .sl_rsp_valid (sl_rsp_valid),
      .sl_rsp_data  (sl_rsp_data),
      .sl_rsp_last  (sl_rsp_last),
      .sl_rsp_err   (sl_rsp_err),
      .din_valid    (din_valid),
      .din_ready    (din_ready),
      .din_uop      (din_uop),
      .din_done     (din_done),
      .ing_valid    (ing_valid),
      .ing_data     (ing_data),
      .ing_hdr      (ing_hdr),
      .ing_job      (ing_job),
      .ing_body     (ing_body),
      .ing_mi       (ing_mi),
      .ing_first    (ing_first),
      .ing_last     (ing_last),
      .ks_req_valid (ks_req_valid),
      .ks_req_ready (ks_req_ready),
      .ks_req_job   (ks_req_job),
      .ks_req_addr  (ks_req_addr),
      .ks_req_bytes (ks_req_bytes),
      .ks_req_after (ks_req_after),
      .ks_req_first (ks_req_first),
      .ks_req_mi    (ks_req_mi),
      .ks_valid     (ks_valid),
      .ks_ready     (ks_ready),
      .ks_data      (ks_data),
      .ks_last      (ks_last),
      .dout_valid   (dout_valid),
      .dout_ready   (dout_ready),
      .dout_uop     (dout_uop),
      .dout_data    (dout_data),
      .dout_done    (dout_done),
      .dctl_valid   (dctl_valid),
      .dctl_ready   (dctl_ready),
      .dctl_uop     (dctl_uop),
      .dctl_data    (dctl_data),
      .dctl_done    (dctl_done),
      .dctl_err     (dctl_err),
      .spw_req_valid(sp_req_valid[`BXM_SPAD_DMA_IN]),
      .spw_req_ready(sp_req_ready[`BXM_SPAD_DMA_IN]),
      .spw_req_write(sp_req_write[`BXM_SPAD_DMA_IN]),
      .spw_req_mode (sp_req_mode[`BXM_SPAD_DMA_IN]),
      .spw_req_job  (sp_req_job[`BXM_SPAD_DMA_IN]),
      .spw_req_lp   (sp_req_lp[`BXM_SPAD_DMA_IN*`BXM_LP_W+:`BXM_LP_W]),
      .spw_req_row  (sp_req_row[`BXM_SPAD_DMA_IN*ROW_W+:ROW_W]),
      .spw_req_logn (sp_req_logn[`BXM_SPAD_DMA_IN*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .spw_req_wdata(sp_req_wdata[`BXM_SPAD_DMA_IN*DATA_W+:DATA_W]),
      .spr_req_valid(sp_req_valid[`BXM_SPAD_DMA_OUT]),
      .spr_req_ready(sp_req_ready[`BXM_SPAD_DMA_OUT]),
      .spr_req_write(sp_req_write[`BXM_SPAD_DMA_OUT]),
      .spr_req_mode (sp_req_mode[`BXM_SPAD_DMA_OUT]),
      .spr_req_job  (sp_req_job[`BXM_SPAD_DMA_OUT]),
      .spr_req_lp   (sp_req_lp[`BXM_SPAD_DMA_OUT*`BXM_LP_W+:`BXM_LP_W]),
      .spr_req_row  (sp_req_row[`BXM_SPAD_DMA_OUT*ROW_W+:ROW_W]),
      .spr_req_logn (sp_req_logn[`BXM_SPAD_DMA_OUT*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .spr_req_wdata(sp_req_wdata[`BXM_SPAD_DMA_OUT*DATA_W+:DATA_W]),
      .spr_rd_valid (sp_rd_valid[`BXM_SPAD_DMA_OUT]),
      .spr_rd_data  (sp_rd_data),
      .crc_valid    (crc_valid),
      .crc_job      (crc_job),
      .crc_body     (crc_body),
      .crc_value    (crc_value),
      .dma_err_valid(dma_err_valid),
      .dma_err_job  (dma_err_job),
      .kill_valid   (kill_valid),
      .kill_job     (kill_job),
      .kill_ack     (dma_kill_ack),
      .srst_req     (srst_req),
      .dma_idle     (dma_idle),
      .m_awvalid    (m_awvalid),
      .m_awready    (m_awready),
      .m_awid       (m_awid),
      .m_awaddr     (m_awaddr),
      .m_awlen      (m_awlen),
      .m_awsize     (m_awsize),
      .m_awburst    (m_awburst),
      .m_wvalid     (m_wvalid),
      .m_wready     (m_wready),
      .m_wdata      (m_wdata),
      .m_wstrb      (m_wstrb),
      .m_wlast      (m_wlast),
      .m_bvalid     (m_bvalid),
      .m_bready     (m_bready),
      .m_bid        (m_bid),
      .m_bresp      (m_bresp),
      .m_arvalid    (m_arvalid),
      .m_arready    (m_arready),
      .m_arid       (m_arid),
      .m_araddr     (m_araddr),
      .m_arlen      (m_arlen),
      .m_arsize     (m_arsize),
      .m_arburst    (m_arburst),
      .m_rvalid     (m_rvalid),
      .m_rready     (m_rready),
      .m_rid        (m_rid),
      .m_rdata      (m_rdata),
      .m_rresp      (m_rresp),
      .m_rlast      (m_rlast)
  );

  // ==========================================================================
  // Header, range and CRC checks
  // ==========================================================================
  bxm_check #(
      .LANES    (LANES),
      .AXI_DW   (AXI_DW),
      .LOGN_MAX (LOGN_MAX),
      .LMAX     (LMAX),
      .MAC_LANES(MAC_LANES)
  ) u_check (
      .clk             (clk),
      .rst             (engine_rst),
      .chk_start_valid (chk_start_valid),
      .chk_start_job   (chk_start_job),
      .chk_start_op    (chk_start_op),
      .chk_start_slot  (chk_start_slot),
      .chk_start_galois(chk_start_galois),
      .kill_valid      (kill_valid),
      .kill_job        (kill_job),
      .c_req_valid     (c_req_valid[`BXM_CP_CHECK]),
      .c_req_ready     (c_req_ready[`BXM_CP_CHECK]),
      .c_req_addr      (c_req_addr[`BXM_CP_CHECK*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid     (c_rsp_valid[`BXM_CP_CHECK]),
      .c_rsp_data      (c_rsp_data[`BXM_CP_CHECK*`BXM_WORD_W+:`BXM_WORD_W]),
      .ing_valid       (ing_valid),
      .ing_data        (ing_data),
      .ing_hdr         (ing_hdr),
      .ing_job         (ing_job),
      .ing_body        (ing_body),
      .ing_mi          (ing_mi),
      .ing_first       (ing_first),
      .ing_last        (ing_last),
      .crc_valid       (crc_valid),
      .crc_job         (crc_job),
      .crc_body        (crc_body),
      .crc_value       (crc_value),
      .chk_hdr_valid   (chk_hdr_valid),
      .chk_hdr_job     (chk_hdr_job),
      .chk_hdr_status  (chk_hdr_status),
      .chk_hdr_limbs   (chk_hdr_limbs),
      .chk_hdr_logn    (chk_hdr_logn),
      .chk_hdr_level   (chk_hdr_level),
      .chk_hdr_noise   (chk_hdr_noise),
      .chk_err_valid   (chk_err_valid),
      .chk_err_job     (chk_err_job),
      .chk_err_status  (chk_err_status),
      .chk_pass_valid  (chk_pass_valid),
      .chk_pass_job    (chk_pass_job),
      .chk_res_crc0    (chk_res_crc0),
      .chk_res_crc1    (chk_res_crc1)
  );

  // ==========================================================================
  // Scratchpad
  // ==========================================================================
  bxm_spad #(
      .LANES     (LANES),
      .SPAD_DEPTH(SPAD_DEPTH),
      .NREQ      (NREQ)
  ) u_spad (
      .clk          (clk),
      .rst          (engine_rst),
      .req_valid    (sp_req_valid),
      .req_ready    (sp_req_ready),
      .req_write    (sp_req_write),
      .req_mode     (sp_req_mode),
      .req_job      (sp_req_job),
      .req_lp       (sp_req_lp),
      .req_row      (sp_req_row),
      .req_logn     (sp_req_logn),
      .req_wdata    (sp_req_wdata),
      .rd_valid     (sp_rd_valid),
      .rd_data      (sp_rd_data),
      .scrub_valid  (scrub_valid),
      .scrub_ready  (scrub_ready),
      .scrub_lp     (scrub_lp),
      .scrub_count  (scrub_count),
      .scrub_logn   (scrub_logn),
      .scrub_done   (scrub_done),
      .ecc_corr     (ecc_corr),
      .ecc_uncorr   (ecc_uncorr),
      .ecc_err_valid(ecc_err_valid),
      .ecc_err_job  (ecc_err_job),
      .ecc_log_bank (ecc_log_bank),
      .ecc_log_word (ecc_log_word),
      .ecc_log_req  (ecc_log_req),
      .ecc_log_job  (ecc_log_job)
  );

  // ==========================================================================
  // Number-theoretic transform
  // ==========================================================================
  bxm_ntt #(
      .LANES   (LANES),
      .LOGN_MAX(LOGN_MAX)
  ) u_ntt (
      .clk        (clk),
      .rst        (engine_rst),
      .uop_valid  (ntt_uop_valid),
      .uop_ready  (ntt_uop_ready),
      .uop        (ntt_uop),
      .uop_done   (ntt_uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (ntt_kill_ack),
      .req_valid  (sp_req_valid[`BXM_SPAD_NTT]),
      .req_ready  (sp_req_ready[`BXM_SPAD_NTT]),
      .req_write  (sp_req_write[`BXM_SPAD_NTT]),
      .req_mode   (sp_req_mode[`BXM_SPAD_NTT]),
      .req_job    (sp_req_job[`BXM_SPAD_NTT]),
      .req_lp     (sp_req_lp[`BXM_SPAD_NTT*`BXM_LP_W+:`BXM_LP_W]),
      .req_row    (sp_req_row[`BXM_SPAD_NTT*ROW_W+:ROW_W]),
      .req_logn   (sp_req_logn[`BXM_SPAD_NTT*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .req_wdata  (sp_req_wdata[`BXM_SPAD_NTT*DATA_W+:DATA_W]),
      .rd_valid   (sp_rd_valid[`BXM_SPAD_NTT]),
      .rd_data    (sp_rd_data),
      .c_req_valid(c_req_valid[`BXM_CP_NTT]),
      .c_req_ready(c_req_ready[`BXM_CP_NTT]),
      .c_req_addr (c_req_addr[`BXM_CP_NTT*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid(c_rsp_valid[`BXM_CP_NTT]),
      .c_rsp_data (c_rsp_data[`BXM_CP_NTT*`BXM_WORD_W+:`BXM_WORD_W]),
      .ntt_active (ntt_active),
      .ntt_fire   (ntt_fire)
  );

  // ==========================================================================
  // Modular multiply lanes
  // ==========================================================================
  bxm_mmul #(
      .LANES (LANES),
      .AXI_DW(AXI_DW)
  ) u_mmul (
      .clk        (clk),
      .rst        (engine_rst),
      .uop_valid  (mmul_uop_valid),
      .uop_ready  (mmul_uop_ready),
      .uop        (mmul_uop),
      .uop_done   (mmul_uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (mmul_kill_ack),
      .req_valid  (sp_req_valid[`BXM_SPAD_MMUL]),
      .req_ready  (sp_req_ready[`BXM_SPAD_MMUL]),
      .req_write  (sp_req_write[`BXM_SPAD_MMUL]),
      .req_mode   (sp_req_mode[`BXM_SPAD_MMUL]),
      .req_job    (sp_req_job[`BXM_SPAD_MMUL]),
      .req_lp     (sp_req_lp[`BXM_SPAD_MMUL*`BXM_LP_W+:`BXM_LP_W]),
      .req_row    (sp_req_row[`BXM_SPAD_MMUL*ROW_W+:ROW_W]),
      .req_logn   (sp_req_logn[`BXM_SPAD_MMUL*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .req_wdata  (sp_req_wdata[`BXM_SPAD_MMUL*DATA_W+:DATA_W]),
      .rd_valid   (sp_rd_valid[`BXM_SPAD_MMUL]),
      .rd_data    (sp_rd_data),
      .c_req_valid(c_req_valid[`BXM_CP_MMUL]),
      .c_req_ready(c_req_ready[`BXM_CP_MMUL]),
      .c_req_addr (c_req_addr[`BXM_CP_MMUL*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid(c_rsp_valid[`BXM_CP_MMUL]),
      .c_rsp_data (c_rsp_data[`BXM_CP_MMUL*`BXM_WORD_W+:`BXM_WORD_W]),
      .ks_valid   (key_valid),
      .ks_ready   (key_ready),
      .ks_data    (key_data)
  );

  // ==========================================================================
  // Fast base conversion
  // ==========================================================================
  bxm_bconv #(
      .LANES    (LANES),
      .MAC_LANES(MAC_LANES),
      .LMAX     (LMAX),
      .MW       (`BXM_MW)
  ) u_bconv (
      .clk        (clk),
      .rst        (engine_rst),
      .uop_valid  (bconv_uop_valid),
      .uop_ready  (bconv_uop_ready),
      .uop        (bconv_uop),
      .uop_done   (bconv_uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (bconv_kill_ack),
      .req_valid  (sp_req_valid[`BXM_SPAD_BCONV]),
      .req_ready  (sp_req_ready[`BXM_SPAD_BCONV]),
      .req_write  (sp_req_write[`BXM_SPAD_BCONV]),
      .req_mode   (sp_req_mode[`BXM_SPAD_BCONV]),
      .req_job    (sp_req_job[`BXM_SPAD_BCONV]),
      .req_lp     (sp_req_lp[`BXM_SPAD_BCONV*`BXM_LP_W+:`BXM_LP_W]),
      .req_row    (sp_req_row[`BXM_SPAD_BCONV*ROW_W+:ROW_W]),
      .req_logn   (sp_req_logn[`BXM_SPAD_BCONV*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .req_wdata  (sp_req_wdata[`BXM_SPAD_BCONV*DATA_W+:DATA_W]),
      .rd_valid   (sp_rd_valid[`BXM_SPAD_BCONV]),
      .rd_data    (sp_rd_data),
      .c_req_valid(c_req_valid[`BXM_CP_BCONV]),
      .c_req_ready(c_req_ready[`BXM_CP_BCONV]),
      .c_req_addr (c_req_addr[`BXM_CP_BCONV*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid(c_rsp_valid[`BXM_CP_BCONV]),
      .c_rsp_data (c_rsp_data[`BXM_CP_BCONV*`BXM_WORD_W+:`BXM_WORD_W])
  );

  // ==========================================================================
  // Scale-and-round and Shenoy-Kumaresan conversion
  // ==========================================================================
  bxm_sksc #(
      .LANES    (LANES),
      .MAC_LANES(MAC_LANES),
      .LMAX     (LMAX),
      .MW       (`BXM_MW)
  ) u_sksc (
      .clk        (clk),
      .rst        (engine_rst),
      .uop_valid  (sksc_uop_valid),
      .uop_ready  (sksc_uop_ready),
      .uop        (sksc_uop),
      .uop_done   (sksc_uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (sksc_kill_ack),
      .req_valid  (sp_req_valid[`BXM_SPAD_SKSC]),
      .req_ready  (sp_req_ready[`BXM_SPAD_SKSC]),
      .req_write  (sp_req_write[`BXM_SPAD_SKSC]),
      .req_mode   (sp_req_mode[`BXM_SPAD_SKSC]),
      .req_job    (sp_req_job[`BXM_SPAD_SKSC]),
      .req_lp     (sp_req_lp[`BXM_SPAD_SKSC*`BXM_LP_W+:`BXM_LP_W]),
      .req_row    (sp_req_row[`BXM_SPAD_SKSC*ROW_W+:ROW_W]),
      .req_logn   (sp_req_logn[`BXM_SPAD_SKSC*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .req_wdata  (sp_req_wdata[`BXM_SPAD_SKSC*DATA_W+:DATA_W]),
      .rd_valid   (sp_rd_valid[`BXM_SPAD_SKSC]),
      .rd_data    (sp_rd_data),
      .c_req_valid(c_req_valid[`BXM_CP_SKSC]),
      .c_req_ready(c_req_ready[`BXM_CP_SKSC]),
      .c_req_addr (c_req_addr[`BXM_CP_SKSC*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid(c_rsp_valid[`BXM_CP_SKSC]),
      .c_rsp_data (c_rsp_data[`BXM_CP_SKSC*`BXM_WORD_W+:`BXM_WORD_W])
  );

  // ==========================================================================
  // Key switching
  // ==========================================================================
  bxm_ksw #(
      .LANES (LANES),
      .AXI_DW(AXI_DW),
      .LMAX  (LMAX),
      .MW    (`BXM_MW)
  ) u_ksw (
      .clk        (clk),
      .rst        (engine_rst),
      .uop_valid  (ksw_uop_valid),
      .uop_ready  (ksw_uop_ready),
      .uop        (ksw_uop),
      .uop_done   (ksw_uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (ksw_kill_ack),
      .req_valid  (sp_req_valid[`BXM_SPAD_KSW]),
      .req_ready  (sp_req_ready[`BXM_SPAD_KSW]),
      .req_write  (sp_req_write[`BXM_SPAD_KSW]),
      .req_mode   (sp_req_mode[`BXM_SPAD_KSW]),
      .req_job    (sp_req_job[`BXM_SPAD_KSW]),
      .req_lp     (sp_req_lp[`BXM_SPAD_KSW*`BXM_LP_W+:`BXM_LP_W]),
      .req_row    (sp_req_row[`BXM_SPAD_KSW*ROW_W+:ROW_W]),
      .req_logn   (sp_req_logn[`BXM_SPAD_KSW*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .req_wdata  (sp_req_wdata[`BXM_SPAD_KSW*DATA_W+:DATA_W]),
      .rd_valid   (sp_rd_valid[`BXM_SPAD_KSW]),
      .rd_data    (sp_rd_data),
      .c_req_valid(c_req_valid[`BXM_CP_KSW]),
      .c_req_ready(c_req_ready[`BXM_CP_KSW]),
      .c_req_addr (c_req_addr[`BXM_CP_KSW*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid(c_rsp_valid[`BXM_CP_KSW]),
      .c_rsp_data (c_rsp_data[`BXM_CP_KSW*`BXM_WORD_W+:`BXM_WORD_W]),
      .ks_req_valid(ks_req_valid),
      .ks_req_ready(ks_req_ready),
      .ks_req_job  (ks_req_job),
      .ks_req_addr (ks_req_addr),
      .ks_req_bytes(ks_req_bytes),
      .ks_req_after(ks_req_after),
      .ks_req_first(ks_req_first),
      .ks_req_mi   (ks_req_mi),
      .ks_valid    (ks_valid),
      .ks_ready    (ks_ready),
      .ks_data     (ks_data),
      .ks_last     (ks_last),
      .key_valid   (key_valid),
      .key_ready   (key_ready),
      .key_data    (key_data)
  );

  // ==========================================================================
  // Galois automorphism
  // ==========================================================================
  bxm_auto #(
      .LANES   (LANES),
      .LOGN_MAX(LOGN_MAX),
      .MW      (`BXM_MW)
  ) u_auto (
      .clk        (clk),
      .rst        (engine_rst),
      .uop_valid  (auto_uop_valid),
      .uop_ready  (auto_uop_ready),
      .uop        (auto_uop),
      .uop_done   (auto_uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (auto_kill_ack),
      .req_valid  (sp_req_valid[`BXM_SPAD_AUTO]),
      .req_ready  (sp_req_ready[`BXM_SPAD_AUTO]),
      .req_write  (sp_req_write[`BXM_SPAD_AUTO]),
      .req_mode   (sp_req_mode[`BXM_SPAD_AUTO]),
      .req_job    (sp_req_job[`BXM_SPAD_AUTO]),
      .req_lp     (sp_req_lp[`BXM_SPAD_AUTO*`BXM_LP_W+:`BXM_LP_W]),
      .req_row    (sp_req_row[`BXM_SPAD_AUTO*ROW_W+:ROW_W]),
      .req_logn   (sp_req_logn[`BXM_SPAD_AUTO*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W]),
      .req_wdata  (sp_req_wdata[`BXM_SPAD_AUTO*DATA_W+:DATA_W]),
      .rd_valid   (sp_rd_valid[`BXM_SPAD_AUTO]),
      .rd_data    (sp_rd_data),
      .c_req_valid(c_req_valid[`BXM_CP_AUTO]),
      .c_req_ready(c_req_ready[`BXM_CP_AUTO]),
      .c_req_addr (c_req_addr[`BXM_CP_AUTO*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
      .c_rsp_valid(c_rsp_valid[`BXM_CP_AUTO]),
      .c_rsp_data (c_rsp_data[`BXM_CP_AUTO*`BXM_WORD_W+:`BXM_WORD_W])
  );

endmodule
