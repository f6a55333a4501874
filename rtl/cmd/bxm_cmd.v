// ============================================================================
// bxm_cmd.v : control core, rings to completions
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

// Build parameters common to every unit, three of them unused here so far
/* verilator lint_off UNUSEDPARAM */
module bxm_cmd #(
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
    input  wire                                   dctl_err,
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
  localparam LOG_LANES = $clog2(LANES);
  localparam [31:0] DEPTH_WORDS = SPAD_DEPTH;

  // ==========================================================================
  // Fetch and decode
  // ==========================================================================
  // A command is fetched only while decode and check are empty, so a fetched
  // command never waits behind another one for its verdict.
  wire                       fetch_valid;
  wire                       fetch_ready;
  wire [  8*`BXM_WORD_W-1:0] fetch_cmd;
  wire [`BXM_CMD_RING_W-1:0] fetch_ring;
  wire                       fetch_phase;
  wire [             AW-1:0] fetch_cq_addr;
  wire                       fetch_err;
  wire                       fetch_idle;
  wire                       front_idle;
  wire                       dec_valid;
  wire                       check_idle;

  bxm_cmd_fetch #(
      .AXI_DW(AXI_DW)
  ) u_fetch (
      .clk           (clk),
      .rst           (rst),
      .enable        (enable),
      .stop          (srst_req),
      .decode_valid  (dec_valid),
      .check_idle    (check_idle),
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
      .out_ring     (dec_ring),
      .out_phase    (dec_phase),
      .out_cq_addr  (dec_cq_addr),
      .out_err      (dec_err)
  );

  // ==========================================================================
  // Verdict at fetch
  // ==========================================================================
  wire                     check_hold_valid;
  wire [  `BXM_SLOT_W-1:0] check_hold_slot;
  wire                     reject_valid;
  wire                     reject_ready;
  wire [`BXM_STATUS_W-1:0] reject_status;
  wire                     pass_valid;
  wire                     pass_ready;
  wire [              7:0] pass_psid;
  wire [              4:0] pass_logn;
  wire [              7:0] pass_limbs;
  wire [              3:0] pass_nb;

  bxm_cmd_check u_check (
      .clk          (clk),
      .rst          (rst),
      .stop         (srst_req),
      .in_valid     (dec_valid),
      .in_release   (dec_ready),
      .in_op        (dec_op),
      .in_slot      (dec_slot),
      .in_galois    (dec_galois),
      .in_addr_key  (dec_addr_key),
      .in_addr_res  (dec_addr_res),
      .in_uses_key  (dec_uses[2]),
      .in_malformed (dec_malformed),
      .in_err       (dec_err),
      .slot_block   (slot_block),
      .slot_loaded  (slot_loaded),
      .hold_valid   (check_hold_valid),
      .hold_slot    (check_hold_slot),
      .c_req_valid  (c_req_valid),
      .c_req_ready  (c_req_ready),
      .c_req_addr   (c_req_addr),
      .c_rsp_valid  (c_rsp_valid),
      .c_rsp_data   (c_rsp_data),
      .reject_valid (reject_valid),
      .reject_ready (reject_ready),
      .reject_status(reject_status),
      .pass_valid   (pass_valid),
      .pass_ready   (pass_ready),
      .pass_psid    (pass_psid),
      .pass_logn    (pass_logn),
      .pass_limbs   (pass_limbs),
      .pass_nb      (pass_nb),
      .idle         (check_idle)
  );

  assign front_idle = !dec_valid && check_idle;

  // ==========================================================================
  // Rejected commands, completed without a job
  // ==========================================================================
  wire                       rej_push_valid;
  wire                       rej_push_ready;
  wire [    `BXM_DOUT_W-1:0] rej_push_uop;
  wire                       rej_issued;
  wire                       rej_done;
  wire [               31:0] rej_t_now;
  wire [               95:0] rej_cpl_image;
  wire [`BXM_CMD_RING_W-1:0] rej_done_ring;
  wire [  `BXM_STATUS_W-1:0] rej_done_status;
  wire                       rej_idle;

  bxm_cmd_reject u_reject (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (reject_valid),
      .push_ready    (reject_ready),
      .push_ring     (dec_ring),
      .push_phase    (dec_phase),
      .push_cq_addr  (dec_cq_addr),
      .push_tag      (dec_tag),
      .push_status   (reject_status),
      .ctl_push_valid(rej_push_valid),
      .ctl_push_ready(rej_push_ready),
      .ctl_push_uop  (rej_push_uop),
      .ctl_issued    (rej_issued),
      .ctl_done      (rej_done),
      .t_now         (rej_t_now),
      .cpl_image     (rej_cpl_image),
      .done_ring     (rej_done_ring),
      .done_status   (rej_done_status),
      .idle          (rej_idle)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  wire [                1:0] job_idle;
  wire [                1:0] job_quiet;
  wire [                1:0] job_killing;
  wire [           4*AW-1:0] job_start       [0:1];
  wire [           4*AW-1:0] job_end         [0:1];
  wire [                1:0] assign_valid;
  wire [      `BXM_OP_W-1:0] assign_op;
  wire [    `BXM_SLOT_W-1:0] assign_slot;
  wire [     `BXM_TAG_W-1:0] assign_tag;
  wire [               31:0] assign_galois;
  wire [           4*AW-1:0] assign_start;
  wire [           4*AW-1:0] assign_end;
  wire                       assign_uses_b;
  wire                       assign_uses_key;
  wire [`BXM_CMD_RING_W-1:0] assign_ring;
  wire                       assign_phase;
  wire [             AW-1:0] assign_cq_addr;
  wire                       assign_dep;
  wire [                7:0] assign_psid;
  wire [                3:0] assign_bsk;
  wire                       park_hold_valid;
  wire [    `BXM_SLOT_W-1:0] park_hold_slot;
  wire                       park_idle;

  bxm_cmd_dispatch u_dispatch (
      .clk            (clk),
      .rst            (rst),
      .stop           (srst_req),
      .in_valid       (pass_valid),
      .in_ready       (pass_ready),
      .in_op          (dec_op),
      .in_slot        (dec_slot),
      .in_barrier     (dec_barrier),
      .in_tag         (dec_tag),
      .in_galois      (dec_galois),
      .in_addr_a      (dec_addr_a),
      .in_addr_b      (dec_addr_b),
      .in_addr_key    (dec_addr_key),
      .in_addr_res    (dec_addr_res),
      .in_uses        (dec_uses),
      .in_ring        (dec_ring),
      .in_phase       (dec_phase),
      .in_cq_addr     (dec_cq_addr),
      .in_psid        (pass_psid),
      .in_logn        (pass_logn),
      .in_limbs       (pass_limbs),
      .in_nb          (pass_nb),
      .hold_valid     (park_hold_valid),
      .hold_slot      (park_hold_slot),
      .job_idle       (job_idle),
      .job_active     (job_active),
      .job0_start     (job_start[0]),
      .job0_end       (job_end[0]),
      .job1_start     (job_start[1]),
      .job1_end       (job_end[1]),
      .assign_valid   (assign_valid),
      .assign_op      (assign_op),
      .assign_slot    (assign_slot),
      .assign_tag     (assign_tag),
      .assign_galois  (assign_galois),
      .assign_start   (assign_start),
      .assign_end     (assign_end),
      .assign_uses_b  (assign_uses_b),
      .assign_uses_key(assign_uses_key),
      .assign_ring    (assign_ring),
      .assign_phase   (assign_phase),
      .assign_cq_addr (assign_cq_addr),
      .assign_dep     (assign_dep),
      .assign_psid    (assign_psid),
      .assign_bsk     (assign_bsk),
      .idle           (park_idle)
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
  // Queues, scoreboard and kill
  // ==========================================================================
  wire                    prog_push_valid;
  wire [             5:0] prog_push_ready;
  wire [  `BXM_TGT_W-1:0] prog_push_target;
  wire                    prog_push_job;
  wire [  `BXM_UOP_W-1:0] prog_push_data;
  wire [  `BXM_SBT_W-1:0] prog_push_sbt;
  wire                    prog_comp_push;
  wire                    ing_push_valid;
  wire                    ing_push_ready;
  wire                    ing_push_job;
  wire [  `BXM_DIN_W-1:0] ing_push_data;
  wire [  `BXM_SBT_W-1:0] ing_push_sbt;
  wire [             1:0] hdr_push_valid;
  wire [             1:0] hdr_push_ready;
  wire [  `BXM_DIN_W-1:0] hdr_push_uop     [0:1];
  wire [             1:0] wb_push_valid;
  wire [             1:0] wb_push_ready;
  wire [ `BXM_DOUT_W-1:0] wb_push_uop      [0:1];
  wire [             1:0] comp_enable;
  wire [             1:0] claim_gnt;
  wire [             1:0] kill_req;
  wire [             1:0] kill_done;
  wire                    kill_busy;
  wire [             5:0] comp_done;
  wire [             1:0] comp_issue;
  wire [             1:0] body_done;
  wire [             5:0] cq_uop_valid;
  wire [6*`BXM_UOP_W-1:0] cq_uop;

  bxm_cmd_issue #(
      .LLPS  (CMD_LPS),
      .DEPTH (UOP_DEPTH),
      .TDEPTH(UOP_TRACK)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .prog_push_valid(prog_push_valid),
      .prog_push_ready(prog_push_ready),
      .prog_push_target(prog_push_target),
      .prog_push_job(prog_push_job),
      .prog_push_data(prog_push_data),
      .prog_push_sbt(prog_push_sbt),
      .ing_push_valid(ing_push_valid),
      .ing_push_ready(ing_push_ready),
      .ing_push_job(ing_push_job),
      .ing_push_data(ing_push_data),
      .ing_push_sbt(ing_push_sbt),
      .hdr_push_valid(hdr_push_valid),
      .hdr_push_ready(hdr_push_ready),
      .hdr_push_uop({hdr_push_uop[1], hdr_push_uop[0]}),
      .wb_push_valid(wb_push_valid),
      .wb_push_ready(wb_push_ready),
      .wb_push_uop({wb_push_uop[1], wb_push_uop[0]}),
      .comp_enable(comp_enable),
      .job_killing(job_killing),
      .claim_gnt(claim_gnt),
      .kill_req(kill_req),
      .kill_done(kill_done),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .kill_busy(kill_busy),
      .comp_done(comp_done),
      .comp_issue(comp_issue),
      .body_done(body_done),
      .din_valid(din_valid),
      .din_ready(din_ready),
      .din_uop(din_uop),
      .din_done(din_done),
      .dout_valid(dout_valid),
      .dout_ready(dout_ready),
      .dout_uop(dout_uop),
      .dout_done(dout_done),
      .cq_uop_valid(cq_uop_valid),
      .cq_uop_ready({
        auto_uop_ready,
        ksw_uop_ready,
        sksc_uop_ready,
        bconv_uop_ready,
        ntt_uop_ready,
        mmul_uop_ready
      }),
      .cq_uop(cq_uop),
      .cq_uop_done({
        auto_uop_done, ksw_uop_done, sksc_uop_done, bconv_uop_done, ntt_uop_done, mmul_uop_done
      }),
      .kill_acks({
        dma_kill_ack,
        auto_kill_ack,
        ksw_kill_ack,
        sksc_kill_ack,
        bconv_kill_ack,
        mmul_kill_ack,
        ntt_kill_ack
      })
  );

  assign {auto_uop_valid, ksw_uop_valid, sksc_uop_valid, bconv_uop_valid, ntt_uop_valid,
          mmul_uop_valid} = cq_uop_valid;
  assign mmul_uop = cq_uop[0*`BXM_UOP_W+:`BXM_UOP_W];
  assign ntt_uop = cq_uop[1*`BXM_UOP_W+:`BXM_UOP_W];
  assign bconv_uop = cq_uop[2*`BXM_UOP_W+:`BXM_UOP_W];
  assign sksc_uop = cq_uop[3*`BXM_UOP_W+:`BXM_UOP_W];
  assign ksw_uop = cq_uop[4*`BXM_UOP_W+:`BXM_UOP_W];
  assign auto_uop = cq_uop[5*`BXM_UOP_W+:`BXM_UOP_W];

  // ==========================================================================
  // Jobs
  // ==========================================================================
  wire [                 1:0] job_released;
  wire [                 1:0] job_claim_clear;
  wire [                 1:0] job_prog_clear;
  wire [                 1:0] job_comp_clear;
  wire [                 1:0] chk_start_req;
  wire [                 1:0] chk_start_gnt;
  wire [                 1:0] claim_req;
  wire [                 7:0] claim_lps       [0:1];
  wire [       `BXM_LP_W-1:0] claim_base      [0:1];
  wire [                 1:0] ingest_req;
  wire [                 1:0] ingest_done;
  wire [                 1:0] prog_req;
  wire [                 1:0] prog_done;
  wire [                 1:0] scrub_req;
  wire [                 1:0] scrub_done_job;
  wire [                 1:0] slot_user;
  wire [     `BXM_SLOT_W-1:0] job_slot        [0:1];
  wire [       `BXM_OP_W-1:0] job_op          [0:1];
  wire [                31:0] job_galois      [0:1];
  wire [                 3:0] job_limbs       [0:1];
  wire [                 3:0] job_bsk         [0:1];
  wire [`BXM_LOGN_CODE_W-1:0] job_logn        [0:1];
  wire [       `BXM_LP_W-1:0] job_lp_base     [0:1];
  wire [ `BXM_CMD_RING_W-1:0] job_ring        [0:1];
  wire [   `BXM_STATUS_W-1:0] job_status      [0:1];
  wire [               511:0] hdr_image       [0:1];
  wire [                95:0] cpl_image       [0:1];
  wire [                31:0] job_t_now       [0:1];
  wire [                 1:0] claim_over;
  wire [                 1:0] ctl_push_valid;
  wire [                 1:0] ctl_push_ready;
  wire [     `BXM_DOUT_W-1:0] ctl_push_uop    [0:1];
  wire [                 1:0] ctl_push_cls    [0:1];
  wire                        ctl_done_valid;
  wire                        ctl_done_job;
  wire [                 1:0] ctl_done_cls;

  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_job
      bxm_cmd_job #(
          .JOB(j)
      ) u_job (
          .clk            (clk),
          .rst            (rst),
          .srst           (srst_req),
          .assign_valid   (assign_valid[j]),
          .assign_op      (assign_op),
          .assign_slot    (assign_slot),
          .assign_tag     (assign_tag),
          .assign_galois  (assign_galois),
          .assign_start   (assign_start),
          .assign_end     (assign_end),
          .assign_uses_b  (assign_uses_b),
          .assign_uses_key(assign_uses_key),
          .assign_bsk     (assign_bsk),
          .assign_ring    (assign_ring),
          .assign_phase   (assign_phase),
          .assign_cq_addr (assign_cq_addr),
          .assign_dep     (assign_dep),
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
          .hdr_push_ready (hdr_push_ready[j]),
          .hdr_push_uop   (hdr_push_uop[j]),
          .claim_req      (claim_req[j]),
          .claim_lps      (claim_lps[j]),
          .claim_gnt      (claim_gnt[j]),
          .claim_base     (claim_base[j]),
          .claim_over     (claim_over[j]),
          .ingest_req     (ingest_req[j]),
          .ingest_done    (ingest_done[j]),
          .prog_req       (prog_req[j]),
          .prog_done      (prog_done[j]),
          .comp_push      (prog_comp_push && (prog_push_job == j)),
          .comp_done      (comp_done[j*3+:3]),
          .comp_issue     (comp_issue[j]),
          .kill_req       (kill_req[j]),
          .kill_done      (kill_done[j]),
          .dout_push_valid(wb_push_valid[j]),
          .dout_push_ready(wb_push_ready[j]),
          .dout_push_uop  (wb_push_uop[j]),
          .dout_done      (body_done[j]),
          .dctl_push_valid(ctl_push_valid[j]),
          .dctl_push_ready(ctl_push_ready[j]),
          .dctl_push_uop  (ctl_push_uop[j]),
          .dctl_push_cls  (ctl_push_cls[j]),
          .dctl_done_valid(ctl_done_valid && (ctl_done_job == j)),
          .dctl_done_cls  (ctl_done_cls),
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
          .claim_clear    (job_claim_clear[j]),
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
  // Body reads, jobs in claim order
  // ==========================================================================
  // A younger job reads its bodies as soon as its region is claimed, while the
  // program generator still expands the older job's program.
  bxm_cmd_ingest u_ingest (
      .clk        (clk),
      .rst        (rst),
      .req        (ingest_req),
      .done       (ingest_done),
      .job_op     ({job_op[1], job_op[0]}),
      .job_limbs  ({job_limbs[1], job_limbs[0]}),
      .job_bsk    ({job_bsk[1], job_bsk[0]}),
      .job_logn   ({job_logn[1], job_logn[0]}),
      .job_lp_base({job_lp_base[1], job_lp_base[0]}),
      .job_addr_a ({job_start[1][0+:AW], job_start[0][0+:AW]}),
      .job_addr_b ({job_start[1][AW+:AW], job_start[0][AW+:AW]}),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .push_valid (ing_push_valid),
      .push_ready (ing_push_ready),
      .push_job   (ing_push_job),
      .push_data  (ing_push_data),
      .push_sbt   (ing_push_sbt)
  );

  // ==========================================================================
  // Program generator, jobs in dispatch order
  // ==========================================================================
  wire [1:0] prog_offer;
  assign prog_offer[0] = prog_req[0] && (!younger[0] || job_prog_clear[1]);
  assign prog_offer[1] = prog_req[1] && (!younger[1] || job_prog_clear[0]);

  bxm_cmd_prog #(
      .LLPS(CMD_LPS)
  ) u_prog (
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
      .job_addr_key({job_start[1][2*AW+:AW], job_start[0][2*AW+:AW]}),
      .kill_valid  (kill_valid),
      .kill_job    (kill_job),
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
      /* verilator lint_off UNUSEDSIGNAL */
      wire [         31:0] capacity_words = DEPTH_WORDS >> rows_shift;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`BXM_LP_W-1:0] capacity = capacity_words[`BXM_LP_W-1:0];
      assign want_words[j] = {24'd0, claim_lps[j]} << rows_shift;
      assign fits[j] = (held_words_reg[1-j] + want_words[j]) <= DEPTH_WORDS;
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
  assign claim_gnt[0] = claim_req[0] && fits[0] && (!younger[0] || job_claim_clear[1]);
  assign claim_gnt[1] = claim_req[1] && fits[1] && (!younger[1] || job_claim_clear[0]) &&
      !claim_gnt[0];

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
  // Control writes and completion events
  // ==========================================================================
  wire       dctl_head_job;
  wire [1:0] dctl_head_cls;
  wire       dctl_head_free;

  bxm_cmd_ctl u_ctl (
      .clk              (clk),
      .rst              (rst),
      .kill_valid       (kill_valid),
      .kill_job         (kill_job),
      .job_killing      (job_killing),
      .job_push_valid   (ctl_push_valid),
      .job_push_ready   (ctl_push_ready),
      .job_push_uop     ({ctl_push_uop[1], ctl_push_uop[0]}),
      .job_push_cls     ({ctl_push_cls[1], ctl_push_cls[0]}),
      .job_hdr_image    ({hdr_image[1], hdr_image[0]}),
      .job_cpl_image    ({cpl_image[1], cpl_image[0]}),
      .job_t_now        ({job_t_now[1], job_t_now[0]}),
      .job_ring         ({job_ring[1], job_ring[0]}),
      .job_status       ({job_status[1], job_status[0]}),
      .done_valid       (ctl_done_valid),
      .done_job         (ctl_done_job),
      .done_cls         (ctl_done_cls),
      .reject_push_valid(rej_push_valid),
      .reject_push_ready(rej_push_ready),
      .reject_push_uop  (rej_push_uop),
      .reject_issued    (rej_issued),
      .reject_done      (rej_done),
      .reject_t_now     (rej_t_now),
      .reject_cpl_image (rej_cpl_image),
      .reject_ring      (rej_done_ring),
      .reject_status    (rej_done_status),
      .dctl_valid       (dctl_valid),
      .dctl_ready       (dctl_ready),
      .dctl_uop         (dctl_uop),
      .dctl_data        (dctl_data),
      .dctl_done        (dctl_done),
      .dctl_err         (dctl_err),
      .dma_err_valid    (dma_err_valid),
      .dma_err_job      (dma_err_job),
      .head_job         (dctl_head_job),
      .head_cls         (dctl_head_cls),
      .head_free        (dctl_head_free),
      .cpl_valid        (cpl_valid),
      .cpl_ring         (cpl_ring),
      .err_count_valid  (err_count_valid),
      .err_count_code   (err_count_code)
  );

  // The head of the control queue is seen only by the bound checker
  wire unused_ctl_head = ^{dctl_head_job, dctl_head_cls, dctl_head_free};

  assign dout_data = 512'd0;

  // ==========================================================================
  // Slot users and software reset
  // ==========================================================================
  // A command is a user of its slot from its slot test at fetch, through the
  // dispatch wait, to the end of its job.
  reg     [`BXM_NSLOTS-1:0] busy_w;
  integer                   s;

  always @(*) begin
    for (s = 0; s < `BXM_NSLOTS; s = s + 1) begin
      busy_w[s] = (check_hold_valid && (check_hold_slot == s[2:0])) ||
          (park_hold_valid && (park_hold_slot == s[2:0])) ||
          (slot_user[0] && (job_slot[0] == s[2:0])) || (slot_user[1] && (job_slot[1] == s[2:0]));
    end
  end

  assign slot_busy = busy_w;

  // Queued rejections are written before the quiet point, because their
  // control writes would otherwise reach bxm_dma during the clear.
  reg quiet_sent_reg;
  wire quiet_now = srst_req && fetch_idle && front_idle && park_idle && rej_idle &&
      (job_quiet == 2'b11) && !kill_busy && dma_idle && !quiet_sent_reg;

  always @(posedge clk) begin
    if (rst) begin
      quiet_sent_reg <= 1'b0;
    end else if (quiet_now) begin
      quiet_sent_reg <= 1'b1;
    end
  end

  assign srst_quiet = quiet_now;

endmodule
