// ============================================================================
// bxm_cmd.v : control core, rings to completions
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

// Build parameters common to every unit, three of them unused here so far
/* verilator lint_off UNUSEDPARAM */
module bxm_cmd #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
) (
    /* verilator lint_on UNUSEDPARAM */
    input  wire                                   clk,
    input  wire                                   rst,
    // Ring registers
    input  wire                                   enable,
    input  wire [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_base,
    input  wire [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2,
    input  wire [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_tail,
    input  wire [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_cq_base,
    output wire [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_head,
    input  wire [                           31:0] watchdog_limit,
    output wire                                   cpl_valid,
    output wire [            `BXM_CMD_RING_W-1:0] cpl_ring,
    output wire                                   err_count_valid,
    output wire [              `BXM_STATUS_W-1:0] err_count_code,
    output wire [                            1:0] job_active,
    // Slots
    input  wire [                `BXM_NSLOTS-1:0] slot_block,
    input  wire [                `BXM_NSLOTS-1:0] slot_loaded,
    output wire [                `BXM_NSLOTS-1:0] slot_busy,
    output wire                                   c_req_valid,
    input  wire                                   c_req_ready,
    output wire [             `BXM_CP_ADDR_W-1:0] c_req_addr,
    input  wire                                   c_rsp_valid,
    input  wire [                           63:0] c_rsp_data,
    // Software reset
    input  wire                                   srst_req,
    output wire                                   srst_quiet,
    // Command fetch
    output wire                                   f_req_valid,
    input  wire                                   f_req_ready,
    output wire [                `BXM_ADDR_W-1:0] f_req_addr,
    output wire [                           23:0] f_req_bytes,
    input  wire                                   f_rsp_valid,
    input  wire [                     AXI_DW-1:0] f_rsp_data,
    input  wire                                   f_rsp_last,
    input  wire                                   f_rsp_err,
    // DMA queues
    output wire                                   din_valid,
    input  wire                                   din_ready,
    output wire [                 `BXM_DIN_W-1:0] din_uop,
    input  wire                                   din_done,
    output wire                                   dout_valid,
    input  wire                                   dout_ready,
    output wire [                `BXM_DOUT_W-1:0] dout_uop,
    output wire [                          511:0] dout_data,
    input  wire                                   dout_done,
    output wire                                   dctl_valid,
    input  wire                                   dctl_ready,
    output wire [                `BXM_DOUT_W-1:0] dctl_uop,
    output wire [                          511:0] dctl_data,
    input  wire                                   dctl_done,
    input  wire                                   dma_err_valid,
    input  wire                                   dma_err_job,
    input  wire                                   dma_kill_ack,
    input  wire                                   dma_idle,
    // Checker
    output wire                                   chk_start_valid,
    output wire                                   chk_start_job,
    output wire [                  `BXM_OP_W-1:0] chk_start_op,
    output wire [                `BXM_SLOT_W-1:0] chk_start_slot,
    output wire [                           31:0] chk_start_galois,
    input  wire                                   chk_hdr_valid,
    input  wire                                   chk_hdr_job,
    input  wire [              `BXM_STATUS_W-1:0] chk_hdr_status,
    input  wire [                            3:0] chk_hdr_limbs,
    input  wire [           `BXM_LOGN_CODE_W-1:0] chk_hdr_logn,
    input  wire [                            7:0] chk_hdr_level,
    input  wire [               `BXM_NOISE_W-1:0] chk_hdr_noise,
    input  wire                                   chk_err_valid,
    input  wire                                   chk_err_job,
    input  wire [              `BXM_STATUS_W-1:0] chk_err_status,
    input  wire                                   chk_pass_valid,
    input  wire                                   chk_pass_job,
    input  wire [                           31:0] chk_res_crc0,
    input  wire [                           31:0] chk_res_crc1,
    // Scratchpad scrub and errors
    output wire                                   scrub_valid,
    input  wire                                   scrub_ready,
    output wire [                  `BXM_LP_W-1:0] scrub_lp,
    output wire [                  `BXM_LP_W-1:0] scrub_count,
    output wire [           `BXM_LOGN_CODE_W-1:0] scrub_logn,
    input  wire                                   scrub_done,
    input  wire                                   ecc_err_valid,
    input  wire                                   ecc_err_job,
    // Kill bus
    output wire                                   kill_valid,
    output wire                                   kill_job,
    // bxm_ntt
    output wire                                   ntt_uop_valid,
    input  wire                                   ntt_uop_ready,
    output wire [                 `BXM_UOP_W-1:0] ntt_uop,
    input  wire                                   ntt_uop_done,
    input  wire                                   ntt_kill_ack,
    // bxm_mmul
    output wire                                   mmul_uop_valid,
    input  wire                                   mmul_uop_ready,
    output wire [                 `BXM_UOP_W-1:0] mmul_uop,
    input  wire                                   mmul_uop_done,
    input  wire                                   mmul_kill_ack,
    // bxm_bconv
    output wire                                   bconv_uop_valid,
    input  wire                                   bconv_uop_ready,
    output wire [                 `BXM_UOP_W-1:0] bconv_uop,
    input  wire                                   bconv_uop_done,
    input  wire                                   bconv_kill_ack,
    // bxm_sksc
    output wire                                   sksc_uop_valid,
    input  wire                                   sksc_uop_ready,
    output wire [                 `BXM_UOP_W-1:0] sksc_uop,
    input  wire                                   sksc_uop_done,
    input  wire                                   sksc_kill_ack,
    // bxm_ksw
    output wire                                   ksw_uop_valid,
    input  wire                                   ksw_uop_ready,
    output wire [                 `BXM_UOP_W-1:0] ksw_uop,
    input  wire                                   ksw_uop_done,
    input  wire                                   ksw_kill_ack,
    // bxm_auto
    output wire                                   auto_uop_valid,
    input  wire                                   auto_uop_ready,
    output wire [                 `BXM_UOP_W-1:0] auto_uop,
    input  wire                                   auto_uop_done,
    input  wire                                   auto_kill_ack
);

  localparam AW = `BXM_ADDR_W;
  localparam SW = `BXM_SBT_W;
  localparam LOG_LANES = $clog2(LANES);
  localparam [31:0] SPAD_DEPTH = `BXM_SPAD_DEPTH;

  // Queue indices, the compute queues in target code order from Q_MMUL
  localparam Q_DIN = 0, Q_DOUT = 1, Q_MMUL = 2, NQ = 8, NCQ = NQ - Q_MMUL;

  // ==========================================================================
  // Fetch and decode
  // ==========================================================================
  wire                       fetch_valid;
  wire                       fetch_ready;
  wire [  8*`BXM_WORD_W-1:0] fetch_cmd;
  wire [`BXM_CMD_RING_W-1:0] fetch_ring;
  wire                       fetch_phase;
  wire [             AW-1:0] fetch_cq_addr;
  wire                       fetch_err;
  wire                       fetch_idle;

  bxm_cmd_fetch #(
      .AXI_DW(AXI_DW)
  ) u_fetch (
      .clk           (clk),
      .rst           (rst),
      .enable        (enable),
      .stop          (srst_req),
      .ring_base     (ring_base),
      .ring_size_log2(ring_size_log2),
      .ring_tail     (ring_tail),
      .ring_cq_base  (ring_cq_base),
      .ring_head     (ring_head),
      .f_req_valid   (f_req_valid),
      .f_req_ready   (f_req_ready),
      .f_req_addr    (f_req_addr),
      .f_req_bytes   (f_req_bytes),
      .f_rsp_valid   (f_rsp_valid),
      .f_rsp_data    (f_rsp_data),
      .f_rsp_last    (f_rsp_last),
      .f_rsp_err     (f_rsp_err),
      .out_valid     (fetch_valid),
      .out_ready     (fetch_ready),
      .out_cmd       (fetch_cmd),
      .out_ring      (fetch_ring),
      .out_phase     (fetch_phase),
      .out_cq_addr   (fetch_cq_addr),
      .out_err       (fetch_err),
      .idle          (fetch_idle)
  );

  wire                       dec_valid;
  wire                       dec_ready;
  wire [      `BXM_OP_W-1:0] dec_op;
  wire [    `BXM_SLOT_W-1:0] dec_slot;
  wire                       dec_barrier;
  wire [     `BXM_TAG_W-1:0] dec_tag;
  wire [               31:0] dec_galois;
  wire [             AW-1:0] dec_addr_a;
  wire [             AW-1:0] dec_addr_b;
  wire [             AW-1:0] dec_addr_key;
  wire [             AW-1:0] dec_addr_res;
  wire [                3:0] dec_uses;
  wire                       dec_malformed;
  wire                       dec_program;
  wire [`BXM_CMD_RING_W-1:0] dec_ring;
  wire                       dec_phase;
  wire [             AW-1:0] dec_cq_addr;
  wire                       dec_err;

  bxm_cmd_decode u_decode (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (fetch_valid),
      .in_ready     (fetch_ready),
      .in_cmd       (fetch_cmd),
      .in_ring      (fetch_ring),
      .in_phase     (fetch_phase),
      .in_cq_addr   (fetch_cq_addr),
      .in_err       (fetch_err),
      .out_valid    (dec_valid),
      .out_ready    (dec_ready),
      .out_op       (dec_op),
      .out_slot     (dec_slot),
      .out_barrier  (dec_barrier),
      .out_tag      (dec_tag),
      .out_galois   (dec_galois),
      .out_addr_a   (dec_addr_a),
      .out_addr_b   (dec_addr_b),
      .out_addr_key (dec_addr_key),
      .out_addr_res (dec_addr_res),
      .out_uses     (dec_uses),
      .out_malformed(dec_malformed),
      .out_program  (dec_program),
      .out_ring     (dec_ring),
      .out_phase    (dec_phase),
      .out_cq_addr  (dec_cq_addr),
      .out_err      (dec_err)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  wire [              1:0] job_idle;
  wire [              1:0] job_quiet;
  wire [              1:0] job_killing;
  wire [         4*AW-1:0] job_start     [0:1];
  wire [         4*AW-1:0] job_end       [0:1];
  wire [              1:0] assign_valid;
  wire [         4*AW-1:0] assign_start;
  wire [         4*AW-1:0] assign_end;
  wire                     assign_dep;
  wire                     assign_now;
  wire [`BXM_STATUS_W-1:0] assign_status;
  wire [              7:0] assign_psid;
  wire [              3:0] assign_bsk;
  wire                     hold_valid;
  wire [  `BXM_SLOT_W-1:0] hold_slot;

  bxm_cmd_dispatch u_dispatch (
      .clk          (clk),
      .rst          (rst),
      .stop         (srst_req),
      .in_valid     (dec_valid),
      .in_ready     (dec_ready),
      .in_op        (dec_op),
      .in_slot      (dec_slot),
      .in_barrier   (dec_barrier),
      .in_addr_a    (dec_addr_a),
      .in_addr_b    (dec_addr_b),
      .in_addr_key  (dec_addr_key),
      .in_addr_res  (dec_addr_res),
      .in_uses      (dec_uses),
      .in_malformed (dec_malformed),
      .in_program   (dec_program),
      .in_err       (dec_err),
      .slot_block   (slot_block),
      .slot_loaded  (slot_loaded),
      .hold_valid   (hold_valid),
      .hold_slot    (hold_slot),
      .c_req_valid  (c_req_valid),
      .c_req_ready  (c_req_ready),
      .c_req_addr   (c_req_addr),
      .c_rsp_valid  (c_rsp_valid),
      .c_rsp_data   (c_rsp_data),
      .job_idle     (job_idle),
      .job_active   (job_active),
      .job0_start   (job_start[0]),
      .job0_end     (job_end[0]),
      .job1_start   (job_start[1]),
      .job1_end     (job_end[1]),
      .assign_valid (assign_valid),
      .assign_start (assign_start),
      .assign_end   (assign_end),
      .assign_dep   (assign_dep),
      .assign_now   (assign_now),
      .assign_status(assign_status),
      .assign_psid  (assign_psid),
      .assign_bsk   (assign_bsk)
  );

  // Age of the two jobs
  reg older_reg;

  always @(posedge clk) begin
    if (rst) begin
      older_reg <= 1'b0;
    end else if (assign_valid[0]) begin
      older_reg <= job_active[1] ? 1'b1 : 1'b0;
    end else if (assign_valid[1]) begin
      older_reg <= job_active[0] ? 1'b0 : 1'b1;
    end
  end

  wire [1:0] younger;
  assign younger[0] = job_active[1] && older_reg;
  assign younger[1] = job_active[0] && !older_reg;

  // ==========================================================================
  // Queues and scoreboard
  // ==========================================================================
  wire [NQ-1:0] q_sb_job;
  wire [NQ*SW-1:0] q_sb_tag;
  wire [NQ-1:0] q_sb_ok;
  wire [NQ-1:0] q_done_valid;
  wire [NQ-1:0] q_done_job;
  wire [NQ*SW-1:0] q_done_sbt;
  wire [NQ-1:0] q_issued;
  wire [NQ-1:0] q_issued_job;

  wire kill_valid_w;
  wire kill_job_w;
  wire [1:0] comp_enable;

  // DMA-in: program bodies ahead of header reads
  wire prog_push_valid;
  wire [`BXM_TGT_W-1:0] prog_push_target;
  wire prog_push_ready;
  wire prog_push_job;
  wire [`BXM_DIN_W-1:0] prog_push_data;
  wire [SW-1:0] prog_push_sbt;
  wire prog_comp_push;
  wire prog_din_valid = prog_push_valid && (prog_push_target == `BXM_TGT_DIN);
  wire [1:0] hdr_push_valid;
  wire [`BXM_DIN_W-1:0] hdr_push_uop[0:1];
  wire din_push_ready;
  wire din_from_hdr = !prog_din_valid && (hdr_push_valid != 2'b00);
  wire din_hdr_job = !hdr_push_valid[0];
  wire din_push_valid = prog_din_valid || din_from_hdr;
  wire din_push_job = din_from_hdr ? din_hdr_job : prog_push_job;
  wire [`BXM_DIN_W-1:0] din_push_data = din_from_hdr ? hdr_push_uop[din_hdr_job] : prog_push_data;
  wire [SW-1:0] din_push_sbt = din_from_hdr ? {SW{1'b0}} : prog_push_sbt;
  wire unused_din_job;
  wire [1:0] unused_din_head_cls;
  wire [1:0] unused_din_cls;

  bxm_cmd_queue #(
      .PW    (`BXM_DIN_W),
      .DEPTH (4),
      .TDEPTH(8)
  ) u_q_din (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (din_push_valid),
      .push_ready  (din_push_ready),
      .push_job    (din_push_job),
      .push_data   (din_push_data),
      .push_sbt    (din_push_sbt),
      .push_cls    (2'd0),
      .kill_valid  (kill_valid_w),
      .kill_job    (kill_job_w),
      .issue_enable(2'b11),
      .sb_job      (q_sb_job[Q_DIN]),
      .sb_tag      (q_sb_tag[Q_DIN*SW+:SW]),
      .sb_ok       (q_sb_ok[Q_DIN]),
      .uop_valid   (din_valid),
      .uop_ready   (din_ready),
      .uop         (din_uop),
      .head_job    (unused_din_job),
      .head_cls    (unused_din_head_cls),
      .unit_done   (din_done),
      .issued      (q_issued[Q_DIN]),
      .issued_job  (q_issued_job[Q_DIN]),
      .done_valid  (q_done_valid[Q_DIN]),
      .done_job    (q_done_job[Q_DIN]),
      .done_sbt    (q_done_sbt[Q_DIN*SW+:SW]),
      .done_cls    (unused_din_cls)
  );

  // DMA-out: result bodies of either job. Writes of a failed job are held
  // from its failure on, because its kill pulse can wait behind the other
  // job's kill.
  wire [            1:0] wb_push_valid;
  wire [`BXM_DOUT_W-1:0] wb_push_uop                   [0:1];
  wire                   dout_push_ready;
  wire                   dout_pick = !wb_push_valid[0];
  wire                   unused_dout_job;
  wire [            1:0] unused_dout_head_cls;
  wire [            1:0] unused_dout_cls;

  bxm_cmd_queue #(
      .PW    (`BXM_DOUT_W),
      .DEPTH (4),
      .TDEPTH(8)
  ) u_q_dout (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (wb_push_valid != 2'b00),
      .push_ready  (dout_push_ready),
      .push_job    (dout_pick),
      .push_data   (wb_push_uop[dout_pick]),
      .push_sbt    ({SW{1'b0}}),
      .push_cls    (`BXM_WCLS_BODY),
      .kill_valid  (kill_valid_w),
      .kill_job    (kill_job_w),
      .issue_enable(~job_killing),
      .sb_job      (q_sb_job[Q_DOUT]),
      .sb_tag      (q_sb_tag[Q_DOUT*SW+:SW]),
      .sb_ok       (q_sb_ok[Q_DOUT]),
      .uop_valid   (dout_valid),
      .uop_ready   (dout_ready),
      .uop         (dout_uop),
      .head_job    (unused_dout_job),
      .head_cls    (unused_dout_head_cls),
      .unit_done   (dout_done),
      .issued      (q_issued[Q_DOUT]),
      .issued_job  (q_issued_job[Q_DOUT]),
      .done_valid  (q_done_valid[Q_DOUT]),
      .done_job    (q_done_job[Q_DOUT]),
      .done_sbt    (q_done_sbt[Q_DOUT*SW+:SW]),
      .done_cls    (unused_dout_cls)
  );

  // Control writes: zero headers, result headers and completions. They have
  // their own queue so that a completion never waits behind the other job's
  // body writes.
  wire [            1:0] ctl_push_valid;
  wire [`BXM_DOUT_W-1:0] ctl_push_uop                  [0:1];
  wire [            1:0] ctl_push_cls                  [0:1];
  wire                   dctl_push_ready;
  wire                   ctl_pick = !ctl_push_valid[0];
  wire                   dctl_head_job;
  wire [            1:0] dctl_head_cls;
  wire                   dctl_done_valid;
  wire                   dctl_done_job;
  wire [            1:0] dctl_done_cls;
  wire                   unused_dctl_sb_job;
  wire [         SW-1:0] unused_dctl_sb_tag;
  wire                   unused_dctl_issued;
  wire                   unused_dctl_issued_job;
  wire [         SW-1:0] unused_dctl_sbt;

  bxm_cmd_queue #(
      .PW    (`BXM_DOUT_W),
      .DEPTH (2),
      .TDEPTH(4)
  ) u_q_dctl (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (ctl_push_valid != 2'b00),
      .push_ready  (dctl_push_ready),
      .push_job    (ctl_pick),
      .push_data   (ctl_push_uop[ctl_pick]),
      .push_sbt    ({SW{1'b0}}),
      .push_cls    (ctl_push_cls[ctl_pick]),
      .kill_valid  (kill_valid_w),
      .kill_job    (kill_job_w),
      .issue_enable(~job_killing),
      .sb_job      (unused_dctl_sb_job),
      .sb_tag      (unused_dctl_sb_tag),
      .sb_ok       (1'b1),
      .uop_valid   (dctl_valid),
      .uop_ready   (dctl_ready),
      .uop         (dctl_uop),
      .head_job    (dctl_head_job),
      .head_cls    (dctl_head_cls),
      .unit_done   (dctl_done),
      .issued      (unused_dctl_issued),
      .issued_job  (unused_dctl_issued_job),
      .done_valid  (dctl_done_valid),
      .done_job    (dctl_done_job),
      .done_sbt    (unused_dctl_sbt),
      .done_cls    (dctl_done_cls)
  );

  // Compute units, in target code order: mmul, ntt, bconv, sksc, ksw, auto
  wire [           NCQ-1:0] cq_uop_valid;
  wire [           NCQ-1:0] cq_uop_ready;
  wire [NCQ*`BXM_UOP_W-1:0] cq_uop;
  wire [           NCQ-1:0] cq_uop_done;
  wire [           NCQ-1:0] cq_push_ready;

  assign cq_uop_ready = {
    auto_uop_ready, ksw_uop_ready, sksc_uop_ready, bconv_uop_ready, ntt_uop_ready, mmul_uop_ready
  };
  assign cq_uop_done = {
    auto_uop_done, ksw_uop_done, sksc_uop_done, bconv_uop_done, ntt_uop_done, mmul_uop_done
  };
  assign {auto_uop_valid, ksw_uop_valid, sksc_uop_valid, bconv_uop_valid, ntt_uop_valid,
          mmul_uop_valid} = cq_uop_valid;
  assign mmul_uop = cq_uop[0*`BXM_UOP_W+:`BXM_UOP_W];
  assign ntt_uop = cq_uop[1*`BXM_UOP_W+:`BXM_UOP_W];
  assign bconv_uop = cq_uop[2*`BXM_UOP_W+:`BXM_UOP_W];
  assign sksc_uop = cq_uop[3*`BXM_UOP_W+:`BXM_UOP_W];
  assign ksw_uop = cq_uop[4*`BXM_UOP_W+:`BXM_UOP_W];
  assign auto_uop = cq_uop[5*`BXM_UOP_W+:`BXM_UOP_W];

  genvar u;
  generate
    for (u = 0; u < NCQ; u = u + 1) begin : g_cq
      localparam [`BXM_TGT_W-1:0] TGT = `BXM_TGT_MMUL + u;
      wire       unused_job;
      wire [1:0] unused_head_cls;
      wire [1:0] unused_cls;

      bxm_cmd_queue #(
          .PW    (`BXM_UOP_W),
          .DEPTH (4),
          .TDEPTH(8)
      ) u_q (
          .clk         (clk),
          .rst         (rst),
          .push_valid  (prog_push_valid && (prog_push_target == TGT)),
          .push_ready  (cq_push_ready[u]),
          .push_job    (prog_push_job),
          .push_data   (prog_push_data[`BXM_UOP_W-1:0]),
          .push_sbt    (prog_push_sbt),
          .push_cls    (2'd0),
          .kill_valid  (kill_valid_w),
          .kill_job    (kill_job_w),
          .issue_enable(comp_enable),
          .sb_job      (q_sb_job[Q_MMUL+u]),
          .sb_tag      (q_sb_tag[(Q_MMUL+u)*SW+:SW]),
          .sb_ok       (q_sb_ok[Q_MMUL+u]),
          .uop_valid   (cq_uop_valid[u]),
          .uop_ready   (cq_uop_ready[u]),
          .uop         (cq_uop[u*`BXM_UOP_W+:`BXM_UOP_W]),
          .head_job    (unused_job),
          .head_cls    (unused_head_cls),
          .unit_done   (cq_uop_done[u]),
          .issued      (q_issued[Q_MMUL+u]),
          .issued_job  (q_issued_job[Q_MMUL+u]),
          .done_valid  (q_done_valid[Q_MMUL+u]),
          .done_job    (q_done_job[Q_MMUL+u]),
          .done_sbt    (q_done_sbt[(Q_MMUL+u)*SW+:SW]),
          .done_cls    (unused_cls)
      );
    end
  endgenerate

  reg prog_ready_w;

  always @(*) begin
    case (prog_push_target)
      `BXM_TGT_DIN:   prog_ready_w = din_push_ready;
      `BXM_TGT_MMUL:  prog_ready_w = cq_push_ready[0];
      `BXM_TGT_NTT:   prog_ready_w = cq_push_ready[1];
      `BXM_TGT_BCONV: prog_ready_w = cq_push_ready[2];
      `BXM_TGT_SKSC:  prog_ready_w = cq_push_ready[3];
      `BXM_TGT_KSW:   prog_ready_w = cq_push_ready[4];
      `BXM_TGT_AUTO:  prog_ready_w = cq_push_ready[5];
      default:        prog_ready_w = 1'b0;
    endcase
  end

  assign prog_push_ready = prog_ready_w;

  wire [1:0] claim_gnt;

  bxm_cmd_sb #(
      .NQ(NQ)
  ) u_sb (
      .clk        (clk),
      .rst        (rst),
      .clear_valid(claim_gnt != 2'b00),
      .clear_job  (claim_gnt[1]),
      .bump_valid (q_done_valid),
      .bump_job   (q_done_job),
      .bump_sbt   (q_done_sbt),
      .chk_job    (q_sb_job),
      .chk_sbt    (q_sb_tag),
      .chk_ok     (q_sb_ok)
  );

  // ==========================================================================
  // Jobs
  // ==========================================================================
  wire [                 1:0] job_released;
  wire [                 1:0] job_prog_clear;
  wire [                 1:0] job_comp_clear;
  wire [                 1:0] chk_start_req;
  wire [                 1:0] chk_start_gnt;
  wire [                 1:0] claim_req;
  wire [                 7:0] claim_lps      [0:1];
  wire [       `BXM_LP_W-1:0] claim_base     [0:1];
  wire [                 1:0] prog_req;
  wire [                 1:0] prog_done;
  wire [                 1:0] kill_req;
  wire [                 1:0] kill_done;
  wire [                 1:0] scrub_req;
  wire [                 1:0] scrub_done_job;
  wire [                 1:0] slot_user;
  wire [     `BXM_SLOT_W-1:0] job_slot       [0:1];
  wire [       `BXM_OP_W-1:0] job_op         [0:1];
  wire [                31:0] job_galois     [0:1];
  wire [                 3:0] job_limbs      [0:1];
  wire [                 3:0] job_bsk        [0:1];
  wire [`BXM_LOGN_CODE_W-1:0] job_logn       [0:1];
  wire [       `BXM_LP_W-1:0] job_lp_base    [0:1];
  wire [ `BXM_CMD_RING_W-1:0] job_ring       [0:1];
  wire [   `BXM_STATUS_W-1:0] job_status     [0:1];
  wire [               511:0] hdr_image      [0:1];
  wire [               127:0] cpl_image      [0:1];
  wire [                31:0] job_t_now      [0:1];
  wire [                 1:0] claim_over;
  wire [                31:0] cpl_t_done;

  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_job
      reg     [2:0] comp_done_count;
      reg           comp_issue;
      integer       c;

      always @(*) begin
        comp_done_count = 3'd0;
        comp_issue      = 1'b0;
        for (c = Q_MMUL; c < NQ; c = c + 1) begin
          comp_done_count = comp_done_count + {2'd0, q_done_valid[c] && (q_done_job[c] == j)};
          comp_issue      = comp_issue || (q_issued[c] && (q_issued_job[c] == j));
        end
      end

      bxm_cmd_job #(
          .JOB(j)
      ) u_job (
          .clk            (clk),
          .rst            (rst),
          .srst           (srst_req),
          .assign_valid   (assign_valid[j]),
          .assign_op      (dec_op),
          .assign_slot    (dec_slot),
          .assign_tag     (dec_tag),
          .assign_galois  (dec_galois),
          .assign_start   (assign_start),
          .assign_end     (assign_end),
          .assign_uses_b  (dec_uses[1]),
          .assign_uses_key(dec_uses[2]),
          .assign_bsk     (assign_bsk),
          .assign_ring    (dec_ring),
          .assign_phase   (dec_phase),
          .assign_cq_addr (dec_cq_addr),
          .assign_dep     (assign_dep),
          .assign_now     (assign_now),
          .assign_status  (assign_status),
          .assign_psid    (assign_psid),
          .other_released (job_released[1-j]),
          .chk_start_req  (chk_start_req[j]),
          .chk_start_gnt  (chk_start_gnt[j]),
          .chk_hdr_valid  (chk_hdr_valid && (chk_hdr_job == j)),
          .chk_hdr_status (chk_hdr_status),
          .chk_hdr_limbs  (chk_hdr_limbs),
          .chk_hdr_logn   (chk_hdr_logn),
          .chk_hdr_level  (chk_hdr_level),
          .chk_hdr_noise  (chk_hdr_noise),
          .chk_pass       (chk_pass_valid && (chk_pass_job == j)),
          .res_crc        (j ? chk_res_crc1 : chk_res_crc0),
          .err_chk_valid  (chk_err_valid && (chk_err_job == j)),
          .err_chk_status (chk_err_status),
          .err_dma        (dma_err_valid && (dma_err_job == j)),
          .err_ecc        (ecc_err_valid && (ecc_err_job == j)),
          .watchdog_limit (watchdog_limit),
          .hdr_push_valid (hdr_push_valid[j]),
          .hdr_push_ready (din_push_ready && din_from_hdr && (din_hdr_job == j)),
          .hdr_push_uop   (hdr_push_uop[j]),
          .claim_req      (claim_req[j]),
          .claim_lps      (claim_lps[j]),
          .claim_gnt      (claim_gnt[j]),
          .claim_base     (claim_base[j]),
          .claim_over     (claim_over[j]),
          .prog_req       (prog_req[j]),
          .prog_done      (prog_done[j]),
          .comp_push      (prog_comp_push && (prog_push_job == j)),
          .comp_done      (comp_done_count),
          .comp_issue     (comp_issue),
          .kill_req       (kill_req[j]),
          .kill_done      (kill_done[j]),
          .dout_push_valid(wb_push_valid[j]),
          .dout_push_ready(dout_push_ready && (dout_pick == j)),
          .dout_push_uop  (wb_push_uop[j]),
          .dout_done      (q_done_valid[Q_DOUT] && (q_done_job[Q_DOUT] == j)),
          .dctl_push_valid(ctl_push_valid[j]),
          .dctl_push_ready(dctl_push_ready && (ctl_pick == j)),
          .dctl_push_uop  (ctl_push_uop[j]),
          .dctl_push_cls  (ctl_push_cls[j]),
          .dctl_done_valid(dctl_done_valid && (dctl_done_job == j)),
          .dctl_done_cls  (dctl_done_cls),
          .t_done         (cpl_t_done),
          .t_now          (job_t_now[j]),
          .hdr_image      (hdr_image[j]),
          .cpl_image      (cpl_image[j]),
          .scrub_req      (scrub_req[j]),
          .scrub_done     (scrub_done_job[j]),
          .idle           (job_idle[j]),
          .quiet          (job_quiet[j]),
          .killing        (job_killing[j]),
          .active         (job_active[j]),
          .slot_user      (slot_user[j]),
          .slot           (job_slot[j]),
          .op             (job_op[j]),
          .galois         (job_galois[j]),
          .limbs          (job_limbs[j]),
          .bsk            (job_bsk[j]),
          .logn           (job_logn[j]),
          .lp_base        (job_lp_base[j]),
          .range_start    (job_start[j]),
          .range_end      (job_end[j]),
          .released       (job_released[j]),
          .prog_clear     (job_prog_clear[j]),
          .comp_clear     (job_comp_clear[j]),
          .ring           (job_ring[j]),
          .status         (job_status[j])
      );

      // A younger job computes only after the older one has finished its own
      assign comp_enable[j] = !younger[j] || job_comp_clear[1-j];
    end
  endgenerate

  // ==========================================================================
  // Program generator, jobs in dispatch order
  // ==========================================================================
  wire [1:0] prog_offer;
  assign prog_offer[0] = prog_req[0] && (!younger[0] || job_prog_clear[1]);
  assign prog_offer[1] = prog_req[1] && (!younger[1] || job_prog_clear[0]);

  bxm_cmd_prog u_prog (
      .clk         (clk),
      .rst         (rst),
      .req         (prog_offer),
      .done        (prog_done),
      .job_op      ({job_op[1], job_op[0]}),
      .job_slot    ({job_slot[1], job_slot[0]}),
      .job_limbs   ({job_limbs[1], job_limbs[0]}),
      .job_bsk     ({job_bsk[1], job_bsk[0]}),
      .job_galois  ({job_galois[1], job_galois[0]}),
      .job_logn    ({job_logn[1], job_logn[0]}),
      .job_lp_base ({job_lp_base[1], job_lp_base[0]}),
      .job_addr_a  ({job_start[1][0+:AW], job_start[0][0+:AW]}),
      .job_addr_b  ({job_start[1][AW+:AW], job_start[0][AW+:AW]}),
      .job_addr_key({job_start[1][2*AW+:AW], job_start[0][2*AW+:AW]}),
      .kill_valid  (kill_valid_w),
      .kill_job    (kill_job_w),
      .push_valid  (prog_push_valid),
      .push_target (prog_push_target),
      .push_ready  (prog_push_ready),
      .push_job    (prog_push_job),
      .push_data   (prog_push_data),
      .push_sbt    (prog_push_sbt),
      .comp_push   (prog_comp_push)
  );

  // ==========================================================================
  // Checker start
  // ==========================================================================
  wire start_pick = !chk_start_req[0];

  assign chk_start_gnt    = {chk_start_req[1] && !chk_start_req[0], chk_start_req[0]};
  assign chk_start_valid  = (chk_start_req != 2'b00);
  assign chk_start_job    = start_pick;
  assign chk_start_op     = job_op[start_pick];
  assign chk_start_slot   = job_slot[start_pick];
  assign chk_start_galois = job_galois[start_pick];

  // ==========================================================================
  // Scratchpad regions, job 0 from the bottom and job 1 from the top
  // ==========================================================================
  reg  [31:0] held_words_reg[0:1];
  wire [31:0] want_words    [0:1];
  wire [ 1:0] fits;

  generate
    for (j = 0; j < 2; j = j + 1) begin : g_region
      wire [          4:0] rows_shift = {3'd0, job_logn[j]} + 5'd12 - LOG_LANES[4:0];
      wire [          4:0] cap_shift = 5'd1 + LOG_LANES[4:0] - {3'd0, job_logn[j]};
      wire [`BXM_LP_W-1:0] capacity = {{(`BXM_LP_W - 2) {1'b0}}, 2'd3} << cap_shift;
      assign want_words[j] = {24'd0, claim_lps[j]} << rows_shift;
      assign fits[j] = (held_words_reg[1-j] + want_words[j]) <= SPAD_DEPTH;
      assign claim_over[j] = {1'b0, claim_lps[j]} > capacity;
      assign claim_base[j] = j ? capacity[`BXM_LP_W-1:0] - {1'b0, claim_lps[j]} : {`BXM_LP_W{1'b0}};

      always @(posedge clk) begin
        if (rst || job_idle[j]) begin
          held_words_reg[j] <= 32'd0;
        end else if (claim_gnt[j]) begin
          held_words_reg[j] <= want_words[j];
        end
      end
    end
  endgenerate

  // Regions are claimed in dispatch order. A younger job holding a region
  // while the older one waits for space would stall both.
  assign claim_gnt[0] = claim_req[0] && fits[0] && (!younger[0] || job_prog_clear[1]);
  assign claim_gnt[1] = claim_req[1] && fits[1] && (!younger[1] || job_prog_clear[0]) &&
      !claim_gnt[0];

  // ==========================================================================
  // Kill sequence, one job at a time
  // ==========================================================================
  localparam NACK = 7;

  reg kill_busy_reg;
  reg kill_job_reg;
  reg kill_pulse_reg;
  reg [NACK-1:0] acks_reg;

  wire [NACK-1:0] acks_in = {
    dma_kill_ack,
    auto_kill_ack,
    ksw_kill_ack,
    sksc_kill_ack,
    bconv_kill_ack,
    mmul_kill_ack,
    ntt_kill_ack
  };
  wire [NACK-1:0] acks_now = acks_reg | acks_in;
  wire kill_all_acked = kill_busy_reg && (&acks_now);

  always @(posedge clk) begin
    if (rst) begin
      kill_busy_reg  <= 1'b0;
      kill_pulse_reg <= 1'b0;
      kill_job_reg   <= 1'b0;
      acks_reg       <= {NACK{1'b0}};
    end else begin
      kill_pulse_reg <= 1'b0;
      if (!kill_busy_reg) begin
        if (kill_req != 2'b00) begin
          kill_busy_reg  <= 1'b1;
          kill_pulse_reg <= 1'b1;
          kill_job_reg   <= !kill_req[0];
          acks_reg       <= {NACK{1'b0}};
        end
      end else if (kill_pulse_reg) begin
        acks_reg <= acks_in;
      end else if (kill_all_acked) begin
        kill_busy_reg <= 1'b0;
      end else begin
        acks_reg <= acks_now;
      end
    end
  end

  assign kill_valid_w = kill_pulse_reg;
  assign kill_job_w = kill_job_reg;
  assign kill_valid = kill_pulse_reg;
  assign kill_job = kill_job_reg;
  assign kill_done = (kill_all_acked && !kill_pulse_reg) ? (kill_job_reg ? 2'b10 : 2'b01) : 2'b00;

  // ==========================================================================
  // Scrub, one region at a time
  // ==========================================================================
  reg [1:0] scrub_state_reg;
  reg       scrub_job_reg;
  localparam [1:0] SCRUB_IDLE = 2'd0, SCRUB_REQ = 2'd1, SCRUB_WAIT = 2'd2;

  always @(posedge clk) begin
    if (rst) begin
      scrub_state_reg <= SCRUB_IDLE;
      scrub_job_reg   <= 1'b0;
    end else begin
      case (scrub_state_reg)
        SCRUB_IDLE: begin
          if (scrub_req != 2'b00) begin
            scrub_job_reg   <= !scrub_req[0];
            scrub_state_reg <= SCRUB_REQ;
          end
        end
        SCRUB_REQ: begin
          if (scrub_ready) begin
            scrub_state_reg <= SCRUB_WAIT;
          end
        end
        default: begin
          if (scrub_done) begin
            scrub_state_reg <= SCRUB_IDLE;
          end
        end
      endcase
    end
  end

  assign scrub_valid = (scrub_state_reg == SCRUB_REQ);
  assign scrub_lp = job_lp_base[scrub_job_reg];
  assign scrub_count = {1'b0, claim_lps[scrub_job_reg]};
  assign scrub_logn = job_logn[scrub_job_reg];
  assign scrub_done_job = ((scrub_state_reg == SCRUB_WAIT) && scrub_done) ?
      (scrub_job_reg ? 2'b10 : 2'b01) : 2'b00;

  // ==========================================================================
  // Inline write data and completion time
  // ==========================================================================
  // T_DONE is taken in the first cycle a completion is offered to bxm_dma and
  // then held, so the payload stays stable until it is accepted.
  reg         offer_held_reg;
  reg  [31:0] offer_time_reg;
  wire [31:0] head_t_now = job_t_now[dctl_head_job];

  always @(posedge clk) begin
    if (rst) begin
      offer_held_reg <= 1'b0;
    end else begin
      offer_held_reg <= dctl_valid && !dctl_ready;
    end
  end

  always @(posedge clk) begin
    if (dctl_valid && !offer_held_reg) begin
      offer_time_reg <= head_t_now;
    end
  end

  assign cpl_t_done = offer_held_reg ? offer_time_reg : head_t_now;

  assign dout_data = 512'd0;
  assign dctl_data = (dctl_head_cls == `BXM_WCLS_HDR) ? hdr_image[dctl_head_job] :
      (dctl_head_cls == `BXM_WCLS_CPL) ? {384'd0, cpl_image[dctl_head_job]} : 512'd0;

  // ==========================================================================
  // Completion events and error counts
  // ==========================================================================
  // The event waits two cycles after the write response, because bxm_dma
  // reports a bus error on the completion write up to two cycles late and it
  // must still be counted as BUS.
  localparam CPL_DELAY = 2;

  reg [CPL_DELAY-1:0] cpl_pipe_valid_reg;
  reg [CPL_DELAY-1:0] cpl_pipe_bus_reg;
  reg [CPL_DELAY-1:0] cpl_pipe_job_reg;
  reg [`BXM_CMD_RING_W-1:0] cpl_pipe_ring_reg[0:CPL_DELAY-1];
  reg [`BXM_STATUS_W-1:0] cpl_pipe_status_reg[0:CPL_DELAY-1];
  integer p;

  wire cpl_event = dctl_done_valid && (dctl_done_cls == `BXM_WCLS_CPL);

  always @(posedge clk) begin
    if (rst) begin
      cpl_pipe_valid_reg <= {CPL_DELAY{1'b0}};
    end else begin
      cpl_pipe_valid_reg <= {cpl_pipe_valid_reg[CPL_DELAY-2:0], cpl_event};
    end
  end

  always @(posedge clk) begin
    cpl_pipe_job_reg[0]    <= dctl_done_job;
    cpl_pipe_ring_reg[0]   <= job_ring[dctl_done_job];
    cpl_pipe_status_reg[0] <= job_status[dctl_done_job];
    cpl_pipe_bus_reg[0]    <= dma_err_valid && (dma_err_job == dctl_done_job);
    for (p = 1; p < CPL_DELAY; p = p + 1) begin
      cpl_pipe_job_reg[p] <= cpl_pipe_job_reg[p-1];
      cpl_pipe_ring_reg[p] <= cpl_pipe_ring_reg[p-1];
      cpl_pipe_status_reg[p] <= cpl_pipe_status_reg[p-1];
      cpl_pipe_bus_reg[p]    <= cpl_pipe_bus_reg[p-1] ||
          (dma_err_valid && (dma_err_job == cpl_pipe_job_reg[p-1]));
    end
  end

  wire cpl_last_job = cpl_pipe_job_reg[CPL_DELAY-1];
  wire cpl_bus = cpl_pipe_bus_reg[CPL_DELAY-1] || (dma_err_valid && (dma_err_job == cpl_last_job));
  wire [`BXM_STATUS_W-1:0] cpl_status = cpl_pipe_status_reg[CPL_DELAY-1];

  assign cpl_valid = cpl_pipe_valid_reg[CPL_DELAY-1];
  assign cpl_ring = cpl_pipe_ring_reg[CPL_DELAY-1];
  assign err_count_valid = cpl_valid && ((cpl_status != `BXM_ST_OK) || cpl_bus);
  assign err_count_code = cpl_bus ? `BXM_ST_BUS : cpl_status;

  // ==========================================================================
  // Slot users and software reset
  // ==========================================================================
  reg     [`BXM_NSLOTS-1:0] busy_w;
  integer                   s;

  always @(*) begin
    for (s = 0; s < `BXM_NSLOTS; s = s + 1) begin
      busy_w[s] = (hold_valid && (hold_slot == s[2:0])) ||
          (slot_user[0] && (job_slot[0] == s[2:0])) || (slot_user[1] && (job_slot[1] == s[2:0]));
    end
  end

  assign slot_busy = busy_w;

  reg quiet_sent_reg;
  wire quiet_now = srst_req && fetch_idle && (job_quiet == 2'b11) && !kill_busy_reg &&
      dma_idle && !quiet_sent_reg;

  always @(posedge clk) begin
    if (rst) begin
      quiet_sent_reg <= 1'b0;
    end else if (quiet_now) begin
      quiet_sent_reg <= 1'b1;
    end
  end

  assign srst_quiet = quiet_now;

endmodule
