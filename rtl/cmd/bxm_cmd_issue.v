// ============================================================================
// bxm_cmd_issue.v : micro-op queues, scoreboard and kill sequence
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_issue #(
    parameter LLPS   = 128,
    parameter DEPTH  = 4,
    parameter TDEPTH = 8
) (
    input  wire                     clk,
    input  wire                     rst,
    // Program generator
    input  wire                     prog_push_valid,
    output wire [              5:0] prog_push_ready,
    input  wire [   `BXM_TGT_W-1:0] prog_push_target,
    input  wire                     prog_push_job,
    input  wire [   `BXM_UOP_W-1:0] prog_push_data,
    input  wire [   `BXM_SBT_W-1:0] prog_push_sbt,
    // Body reads
    input  wire                     ing_push_valid,
    output wire                     ing_push_ready,
    input  wire                     ing_push_job,
    input  wire [   `BXM_DIN_W-1:0] ing_push_data,
    input  wire [   `BXM_SBT_W-1:0] ing_push_sbt,
    // Header reads and result bodies of the jobs
    input  wire [              1:0] hdr_push_valid,
    output wire [              1:0] hdr_push_ready,
    input  wire [ 2*`BXM_DIN_W-1:0] hdr_push_uop,
    input  wire [              1:0] wb_push_valid,
    output wire [              1:0] wb_push_ready,
    input  wire [2*`BXM_DOUT_W-1:0] wb_push_uop,
    // Job state
    input  wire [              1:0] comp_enable,
    input  wire [              1:0] job_killing,
    input  wire [              1:0] claim_gnt,
    input  wire [              1:0] kill_req,
    output wire [              1:0] kill_done,
    output wire                     kill_valid,
    output wire                     kill_job,
    output wire                     kill_busy,
    output wire [              5:0] comp_done,
    output wire [              1:0] comp_issue,
    output wire [              1:0] body_done,
    // bxm_dma queues
    output wire                     din_valid,
    input  wire                     din_ready,
    output wire [   `BXM_DIN_W-1:0] din_uop,
    input  wire                     din_done,
    output wire                     dout_valid,
    input  wire                     dout_ready,
    output wire [  `BXM_DOUT_W-1:0] dout_uop,
    input  wire                     dout_done,
    // Compute units in target code order, acknowledges with bxm_dma last
    output wire [              5:0] cq_uop_valid,
    input  wire [              5:0] cq_uop_ready,
    output wire [ 6*`BXM_UOP_W-1:0] cq_uop,
    input  wire [              5:0] cq_uop_done,
    input  wire [              6:0] kill_acks
);

  localparam SW = `BXM_SBT_W;

  // Queue indices, the compute queues in target code order from Q_MMUL
  localparam Q_DIN = 0, Q_DOUT = 1, Q_MMUL = 2, NQ = 8, NCQ = NQ - Q_MMUL;

  // ==========================================================================
  // Queues and scoreboard
  // ==========================================================================
  wire [NQ-1:0] q_sb_hold;
  wire [NQ-1:0] q_sb_job;
  wire [NQ*SW-1:0] q_sb_tag;
  wire [NQ-1:0] q_sb_ok;
  wire [NQ-1:0] q_done_valid;
  wire [NQ-1:0] q_done_job;
  wire [NQ-1:0] q_bump_valid;
  wire [NQ-1:0] q_bump_job;
  wire [NQ*SW-1:0] q_bump_sbt;
  wire [NQ-1:0] q_bump_ack;
  wire [NQ-1:0] q_issued;
  wire [NQ-1:0] q_issued_job;

  wire kill_valid_w;
  wire kill_job_w;

  // DMA-in: header reads ahead of body reads. A job reads at most three
  // headers, so the bodies of the other job are held up only briefly.
  wire din_push_ready;
  wire din_from_hdr = (hdr_push_valid != 2'b00);
  wire din_hdr_job = !hdr_push_valid[0];
  wire din_push_valid = din_from_hdr || ing_push_valid;
  wire din_push_job = din_from_hdr ? din_hdr_job : ing_push_job;
  wire [`BXM_DIN_W-1:0] din_push_data = din_from_hdr ? hdr_push_uop[din_hdr_job*`BXM_DIN_W+:`BXM_DIN_W] : ing_push_data;
  wire [SW-1:0] din_push_sbt = din_from_hdr ? {SW{1'b0}} : ing_push_sbt;
  wire unused_din_job;
  wire unused_din_free;
  wire unused_din_done_free;
  wire [1:0] unused_din_head_cls;
  wire [1:0] unused_din_cls;

  bxm_cmd_queue #(
      .PW    (`BXM_DIN_W),
      .DEPTH (DEPTH),
      .TDEPTH(TDEPTH)
  ) u_q_din (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (din_push_valid),
      .push_ready  (din_push_ready),
      .push_job    (din_push_job),
      .push_free   (1'b0),
      .push_data   (din_push_data),
      .push_sbt    (din_push_sbt),
      .push_cls    (2'd0),
      .kill_valid  (kill_valid_w),
      .kill_job    (kill_job_w),
      .issue_enable(2'b11),
      .sb_hold     (q_sb_hold[Q_DIN]),
      .sb_job      (q_sb_job[Q_DIN]),
      .sb_tag      (q_sb_tag[Q_DIN*SW+:SW]),
      .sb_ok       (q_sb_ok[Q_DIN]),
      .uop_valid   (din_valid),
      .uop_ready   (din_ready),
      .uop         (din_uop),
      .head_job    (unused_din_job),
      .head_free   (unused_din_free),
      .head_cls    (unused_din_head_cls),
      .unit_done   (din_done),
      .issued      (q_issued[Q_DIN]),
      .issued_job  (q_issued_job[Q_DIN]),
      .done_valid  (q_done_valid[Q_DIN]),
      .done_job    (q_done_job[Q_DIN]),
      .done_free   (unused_din_done_free),
      .bump_valid  (q_bump_valid[Q_DIN]),
      .bump_job    (q_bump_job[Q_DIN]),
      .bump_sbt    (q_bump_sbt[Q_DIN*SW+:SW]),
      .bump_ack    (q_bump_ack[Q_DIN]),
      .done_cls    (unused_din_cls)
  );

  // DMA-out: result bodies of either job. Writes of a failed job are held
  // from its failure on, because its kill pulse can wait behind the other
  // job's kill.
  wire       dout_push_ready;
  wire       dout_pick = !wb_push_valid[0];
  wire       unused_dout_job;
  wire       unused_dout_free;
  wire       unused_dout_done_free;
  wire [1:0] unused_dout_head_cls;
  wire [1:0] unused_dout_cls;

  bxm_cmd_queue #(
      .PW    (`BXM_DOUT_W),
      .DEPTH (DEPTH),
      .TDEPTH(TDEPTH)
  ) u_q_dout (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (wb_push_valid != 2'b00),
      .push_ready  (dout_push_ready),
      .push_job    (dout_pick),
      .push_free   (1'b0),
      .push_data   (wb_push_uop[dout_pick*`BXM_DOUT_W+:`BXM_DOUT_W]),
      .push_sbt    ({SW{1'b0}}),
      .push_cls    (`BXM_WCLS_BODY),
      .kill_valid  (kill_valid_w),
      .kill_job    (kill_job_w),
      .issue_enable(~job_killing),
      .sb_hold     (q_sb_hold[Q_DOUT]),
      .sb_job      (q_sb_job[Q_DOUT]),
      .sb_tag      (q_sb_tag[Q_DOUT*SW+:SW]),
      .sb_ok       (q_sb_ok[Q_DOUT]),
      .uop_valid   (dout_valid),
      .uop_ready   (dout_ready),
      .uop         (dout_uop),
      .head_job    (unused_dout_job),
      .head_free   (unused_dout_free),
      .head_cls    (unused_dout_head_cls),
      .unit_done   (dout_done),
      .issued      (q_issued[Q_DOUT]),
      .issued_job  (q_issued_job[Q_DOUT]),
      .done_valid  (q_done_valid[Q_DOUT]),
      .done_job    (q_done_job[Q_DOUT]),
      .done_free   (unused_dout_done_free),
      .bump_valid  (q_bump_valid[Q_DOUT]),
      .bump_job    (q_bump_job[Q_DOUT]),
      .bump_sbt    (q_bump_sbt[Q_DOUT*SW+:SW]),
      .bump_ack    (q_bump_ack[Q_DOUT]),
      .done_cls    (unused_dout_cls)
  );

  // Compute units, in target code order: mmul, ntt, bconv, sksc, ksw, auto
  wire [NCQ-1:0] cq_push_ready;

  genvar u;
  generate
    for (u = 0; u < NCQ; u = u + 1) begin : g_cq
      localparam [`BXM_TGT_W-1:0] TGT = `BXM_TGT_MMUL + u;
      wire       unused_job;
      wire       unused_free;
      wire       unused_done_free;
      wire [1:0] unused_head_cls;
      wire [1:0] unused_cls;

      bxm_cmd_queue #(
          .PW    (`BXM_UOP_W),
          .DEPTH (DEPTH),
          .TDEPTH(TDEPTH)
      ) u_q (
          .clk         (clk),
          .rst         (rst),
          .push_valid  (prog_push_valid && (prog_push_target == TGT)),
          .push_ready  (cq_push_ready[u]),
          .push_job    (prog_push_job),
          .push_free   (1'b0),
          .push_data   (prog_push_data),
          .push_sbt    (prog_push_sbt),
          .push_cls    (2'd0),
          .kill_valid  (kill_valid_w),
          .kill_job    (kill_job_w),
          .issue_enable(comp_enable),
          .sb_hold     (q_sb_hold[Q_MMUL+u]),
          .sb_job      (q_sb_job[Q_MMUL+u]),
          .sb_tag      (q_sb_tag[(Q_MMUL+u)*SW+:SW]),
          .sb_ok       (q_sb_ok[Q_MMUL+u]),
          .uop_valid   (cq_uop_valid[u]),
          .uop_ready   (cq_uop_ready[u]),
          .uop         (cq_uop[u*`BXM_UOP_W+:`BXM_UOP_W]),
          .head_job    (unused_job),
          .head_free   (unused_free),
          .head_cls    (unused_head_cls),
          .unit_done   (cq_uop_done[u]),
          .issued      (q_issued[Q_MMUL+u]),
          .issued_job  (q_issued_job[Q_MMUL+u]),
          .done_valid  (q_done_valid[Q_MMUL+u]),
          .done_job    (q_done_job[Q_MMUL+u]),
          .done_free   (unused_done_free),
          .bump_valid  (q_bump_valid[Q_MMUL+u]),
          .bump_job    (q_bump_job[Q_MMUL+u]),
          .bump_sbt    (q_bump_sbt[(Q_MMUL+u)*SW+:SW]),
          .bump_ack    (q_bump_ack[Q_MMUL+u]),
          .done_cls    (unused_cls)
      );
    end
  endgenerate

  // bxm_cmd_prog selects the ready of its own target
  assign prog_push_ready = cq_push_ready;

  // ==========================================================================
  // Completion pick, one micro-op per cycle
  // ==========================================================================
  // A queue keeps a completed micro-op in its tracker until it is taken here,
  // so completions that meet in one cycle wait instead of being summed. The
  // pick is registered on this side of the scoreboard's pins.
  reg [NQ-1:0] pick_grant;
  reg [SW-1:0] pick_grant_sbt;
  reg pick_grant_job;
  reg pick_valid_reg;
  reg pick_job_reg;
  reg [SW-1:0] pick_sbt_reg;
  reg clear_valid_reg;
  reg clear_job_reg;
  integer q;

  always @(*) begin
    pick_grant     = {NQ{1'b0}};
    pick_grant_sbt = {SW{1'b0}};
    pick_grant_job = 1'b0;
    for (q = NQ - 1; q >= 0; q = q - 1) begin
      if (q_bump_valid[q]) begin
        pick_grant     = {{(NQ - 1) {1'b0}}, 1'b1} << q;
        pick_grant_sbt = q_bump_sbt[q*SW+:SW];
        pick_grant_job = q_bump_job[q];
      end
    end
  end

  assign q_bump_ack = pick_grant;

  // A claimed region is cleared a cycle after its grant. The job's first
  // micro-op reaches a queue head no earlier than three cycles after it.
  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg  <= 1'b0;
      clear_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg  <= (q_bump_valid != {NQ{1'b0}});
      clear_valid_reg <= (claim_gnt != 2'b00);
    end
    pick_job_reg  <= pick_grant_job;
    pick_sbt_reg  <= pick_grant_sbt;
    clear_job_reg <= claim_gnt[1];
  end

  bxm_cmd_sb #(
      .NQ  (NQ),
      .LLPS(LLPS)
  ) u_sb (
      .clk        (clk),
      .rst        (rst),
      .clear_valid(clear_valid_reg),
      .clear_job  (clear_job_reg),
      .pick_valid (pick_valid_reg),
      .pick_job   (pick_job_reg),
      .pick_sbt   (pick_sbt_reg),
      .chk_hold   (q_sb_hold),
      .chk_job    (q_sb_job),
      .chk_sbt    (q_sb_tag),
      .chk_ok     (q_sb_ok)
  );

  // ==========================================================================
  // Kill sequence, one job at a time
  // ==========================================================================
  localparam NACK = 7;

  reg kill_busy_reg;
  reg kill_job_reg;
  reg kill_pulse_reg;
  reg [NACK-1:0] acks_reg;

  wire [NACK-1:0] acks_in = kill_acks;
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
  assign kill_busy = kill_busy_reg;
  assign kill_done = (kill_all_acked && !kill_pulse_reg) ? (kill_job_reg ? 2'b10 : 2'b01) : 2'b00;

  assign hdr_push_ready = {
    din_push_ready && din_from_hdr && din_hdr_job, din_push_ready && din_from_hdr && !din_hdr_job
  };
  assign ing_push_ready = din_push_ready && !din_from_hdr;
  assign wb_push_ready = {dout_push_ready && dout_pick, dout_push_ready && !dout_pick};
  assign kill_valid = kill_valid_w;
  assign kill_job = kill_job_w;

  // ==========================================================================
  // Events per job
  // ==========================================================================
  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_job
      reg     [2:0] done_count;
      reg           issue_any;
      integer       c;

      always @(*) begin
        done_count = 3'd0;
        issue_any  = 1'b0;
        for (c = Q_MMUL; c < NQ; c = c + 1) begin
          done_count = done_count + {2'd0, q_done_valid[c] && (q_done_job[c] == j)};
          issue_any  = issue_any || (q_issued[c] && (q_issued_job[c] == j));
        end
      end

      assign comp_done[j*3+:3] = done_count;
      assign comp_issue[j]     = issue_any;
      assign body_done[j]      = q_done_valid[Q_DOUT] && (q_done_job[Q_DOUT] == j);
    end
  endgenerate

endmodule
