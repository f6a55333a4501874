// ============================================================================
// bxm_formal_cpl.sv : completion writes of rejects and jobs
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_formal_cpl #(
    parameter DEPTH       = 4,
    parameter V_GAP       = 1,
    parameter REJECT_BASE = 8,
    parameter HEADER_BASE = 9,
    parameter KILL_BASE   = 8,
    parameter BODY_BASE   = 8,
    parameter REJECT_A    = 11,
    parameter HEADER_A    = 3,
    parameter KILL_A      = 2,
    parameter BODY_A      = 2,
    parameter HEADER_AW   = 8
) (
    input wire                   clk,
    // Rejected commands
    input wire                   verdict_in,
    input wire                   verdict_watch,
    input wire [`BXM_ADDR_W-1:0] verdict_cq,
    // Jobs
    input wire [            1:0] run_go,
    input wire [            1:0] wb_go,
    input wire [            1:0] fail_go,
    input wire                   kill_pick,
    input wire [            1:0] kill_ack_go,
    input wire [            1:0] body_ready,
    input wire [            1:0] body_answer,
    // Control write queue of bxm_dma
    input wire                   dctl_ready,
    input wire                   dctl_answer,
    input wire                   dctl_err_in,
    input wire                   dma_err_valid,
    input wire                   dma_err_job
);

  localparam AW = `BXM_ADDR_W;
  localparam ADDR_LSB = 14;
  localparam [2:0] M_IDLE = 3'd0, M_RUN = 3'd1, M_WB = 3'd2, M_KILL = 3'd3, M_CPL = 3'd4;
  localparam [3:0] WB_IDLE = 4'd0, WB_ZHDR = 4'd1, WB_ZWAIT = 4'd2, WB_BODY = 4'd3, WB_BWAIT = 4'd4,
      WB_HDR = 4'd5, WB_HWAIT = 4'd6, WB_HSETTLE = 4'd7, WB_CPL = 4'd8, WB_CWAIT = 4'd9;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  reg  init_reg = 1'b1;
  wire rst = init_reg;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  integer                       t;

  // ==========================================================================
  // Rejected commands
  // ==========================================================================
  wire                          rej_push_ready;
  wire                          rej_ctl_valid;
  wire                          rej_ctl_ready;
  wire    [    `BXM_DOUT_W-1:0] rej_ctl_uop;
  wire                          rej_issued;
  wire                          rej_done;
  wire    [               31:0] rej_t_now;
  wire    [               95:0] rej_cpl_image;
  wire    [`BXM_CMD_RING_W-1:0] rej_done_ring;
  wire    [  `BXM_STATUS_W-1:0] rej_done_status;
  wire                          rej_idle;

  bxm_cmd_reject #(
      .DEPTH(DEPTH)
  ) u_reject (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (verdict_in),
      .push_ready    (rej_push_ready),
      .push_ring     (2'd0),
      .push_phase    (1'b0),
      .push_cq_addr  ({{(AW - 1) {1'b0}}, verdict_cq[0]}),
      .push_tag      (16'd0),
      .push_status   (8'd0),
      .ctl_push_valid(rej_ctl_valid),
      .ctl_push_ready(rej_ctl_ready),
      .ctl_push_uop  (rej_ctl_uop),
      .ctl_issued    (rej_issued),
      .ctl_done      (rej_done),
      .t_now         (rej_t_now),
      .cpl_image     (rej_cpl_image),
      .done_ring     (rej_done_ring),
      .done_status   (rej_done_status),
      .idle          (rej_idle)
  );

  // A verdict is held until the queue takes it, as bxm_cmd_check holds it.
  // Address bit 0 of a completion is free, so it marks the watched command.
  reg verdict_held_reg;
  reg verdict_mark_reg;

  always @(posedge clk) begin
    if (rst) begin
      verdict_held_reg <= 1'b0;
    end else begin
      verdict_held_reg <= verdict_in && !rej_push_ready;
    end
    verdict_mark_reg <= verdict_cq[0];
  end

  always @(*) begin
    if (!rst && verdict_held_reg) begin
      assume (verdict_in && (verdict_cq[0] == verdict_mark_reg));
    end
  end

  // A new verdict comes at least V_GAP cycles after the previous one was
  // taken, which the fetch and check of one command at a time guarantee
  reg [7:0] verdict_gap_reg;

  always @(posedge clk) begin
    if (rst) begin
      verdict_gap_reg <= V_GAP;
    end else if (verdict_in && rej_push_ready) begin
      verdict_gap_reg <= 8'd1;
    end else if (verdict_gap_reg != V_GAP) begin
      verdict_gap_reg <= verdict_gap_reg + 8'd1;
    end
  end

  always @(*) begin
    if (!rst && verdict_in && !verdict_held_reg) begin
      assume (verdict_gap_reg == V_GAP);
    end
  end

  // ==========================================================================
  // Control writes
  // ==========================================================================
  reg  [                1:0] killing_reg;
  reg  [                1:0] pulsed_reg;
  reg                        kill_valid_reg;
  reg                        kill_job_reg;
  wire [                1:0] job_push_valid;
  wire [                1:0] job_push_ready;
  wire [  2*`BXM_DOUT_W-1:0] job_push_uop;
  wire [                3:0] job_push_cls;
  wire [             1023:0] job_hdr_image;
  wire [              191:0] job_cpl_image;
  wire                       done_valid;
  wire                       done_job;
  wire [                1:0] done_cls;
  wire                       dctl_valid;
  wire [    `BXM_DOUT_W-1:0] dctl_uop;
  wire [              511:0] dctl_data;
  wire                       dctl_done;
  wire                       dctl_err;
  wire                       head_job;
  wire [                1:0] head_cls;
  wire                       head_free;
  wire                       cpl_valid;
  wire [`BXM_CMD_RING_W-1:0] cpl_ring;
  wire                       err_count_valid;
  wire [  `BXM_STATUS_W-1:0] err_count_code;

  bxm_cmd_ctl u_ctl (
      .clk              (clk),
      .rst              (rst),
      .kill_valid       (kill_valid_reg),
      .kill_job         (kill_job_reg),
      .job_killing      (killing_reg),
      .job_push_valid   (job_push_valid),
      .job_push_ready   (job_push_ready),
      .job_push_uop     (job_push_uop),
      .job_push_cls     (job_push_cls),
      .job_hdr_image    (job_hdr_image),
      .job_cpl_image    (job_cpl_image),
      .job_t_now        (64'd0),
      .job_ring         (4'd0),
      .job_status       (16'd0),
      .done_valid       (done_valid),
      .done_job         (done_job),
      .done_cls         (done_cls),
      .reject_push_valid(rej_ctl_valid),
      .reject_push_ready(rej_ctl_ready),
      .reject_push_uop  (rej_ctl_uop),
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
      .head_job         (head_job),
      .head_cls         (head_cls),
      .head_free        (head_free),
      .cpl_valid        (cpl_valid),
      .cpl_ring         (cpl_ring),
      .err_count_valid  (err_count_valid),
      .err_count_code   (err_count_code)
  );

  // ==========================================================================
  // bxm_dma control writes, answered in issue order
  // ==========================================================================
  // bxm_dma takes an offered write and answers it after any number of
  // cycles. A write of a job that is killed before its answer is dropped
  // with no done, as in bxm_dma.
  reg  [3:0] t_valid_reg;
  reg  [3:0] t_free_reg;
  reg  [3:0] t_job_reg;

  wire       dctl_issue = dctl_valid && dctl_ready;
  wire       kill_hits                             [0:3];
  wire [3:0] live;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_track
      assign kill_hits[g] = kill_valid_reg && !t_free_reg[g] && (t_job_reg[g] == kill_job_reg);
      assign live[g] = t_valid_reg[g] && !kill_hits[g];
    end
  endgenerate

  wire answer_now = live[0] && dctl_answer;

  assign dctl_done = answer_now;
  assign dctl_err  = answer_now && dctl_err_in;

  reg [3:0] n_valid;
  reg [3:0] n_free;
  reg [3:0] n_job;
  reg [3:0] keep;
  reg [2:0] fill;

  // Compact the live entries, oldest first, then append the issued write
  always @(*) begin
    keep = live;
    if (answer_now) begin
      keep[0] = 1'b0;
    end
    n_valid = 4'd0;
    n_free  = 4'd0;
    n_job   = 4'd0;
    fill    = 3'd0;
    for (t = 0; t < 4; t = t + 1) begin
      if (keep[t]) begin
        n_valid[fill[1:0]] = 1'b1;
        n_free[fill[1:0]]  = t_free_reg[t];
        n_job[fill[1:0]]   = t_job_reg[t];
        fill               = fill + 3'd1;
      end
    end
    if (dctl_issue && (fill < 3'd4)) begin
      n_valid[fill[1:0]] = 1'b1;
      n_free[fill[1:0]]  = head_free;
      n_job[fill[1:0]]   = head_job;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      t_valid_reg <= 4'd0;
    end else begin
      t_valid_reg <= n_valid;
    end
    t_free_reg <= n_free;
    t_job_reg  <= n_job;
  end

  // The tracker of bxm_cmd_ctl holds four writes, so the model never has to
  // drop an issued one
  a_state_track_room :
  assert property (@(posedge clk) rst || !dctl_issue || (fill < 3'd4));

  // Own cycles leave out those in which the completion path waits for
  // bxm_dma, and those in which an aborted job still waits for its kill
  // pulse, because its queued writes are held until the kill drops them
  wire dma_wait = (dctl_valid && !dctl_ready) || (u_ctl.u_q_dctl.t_count_reg == 3'd4) ||
      ((killing_reg & ~pulsed_reg) != 2'b00);

  // ==========================================================================
  // Jobs, from the end of compute to the completion write
  // ==========================================================================
  // Each job runs a write-back or fails into a kill, as bxm_cmd_job does.
  // A failure can come until the header's release. The kill pulse is
  // sent once per kill, one job at a time, and the acknowledge follows it.
  reg [2:0] mode_reg[0:1];
  reg [1:0] cpl_start_reg;
  wire [1:0] wb_released;
  wire [1:0] wb_finished;
  wire [1:0] kill_wanted;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_job
      wire [2:0] mode = mode_reg[g];
      wire can_fail = (mode == M_RUN) || ((mode == M_WB) && !wb_released[g]);
      wire fail = can_fail && fail_go[g];
      wire start_full = (mode == M_RUN) && wb_go[g] && !fail;
      wire kill_done = (mode == M_KILL) && pulsed_reg[g] && !kill_valid_reg && kill_ack_go[g];
      wire body_push_valid;
      wire [`BXM_DOUT_W-1:0] body_push_uop;

      assign kill_wanted[g] = (mode == M_KILL) && !pulsed_reg[g];

      // One limb, since the body length does not change the completion path
      bxm_cmd_wb #(
          .JOB(g)
      ) u_wb (
          .clk            (clk),
          .rst            (rst),
          .start_full     (start_full),
          .start_cpl      (cpl_start_reg[g]),
          .cancel         (mode == M_KILL),
          .res_addr       ({AW{1'b0}}),
          .cq_addr        ({AW{1'b0}}),
          .tag            (16'd0),
          .phase          (1'b0),
          .status         (8'd0),
          .psid           (8'd0),
          .logn           (2'd0),
          .limbs          (4'd1),
          .level          (8'd0),
          .noise          (16'd0),
          .crc            (32'd0),
          .t_detect       (32'd0),
          .lp_base        ({`BXM_LP_W{1'b0}}),
          .res_c0         (7'd0),
          .res_c1         (7'd0),
          .res_step2      (1'b0),
          .body_push_valid(body_push_valid),
          .body_push_ready(body_ready[g]),
          .body_push_uop  (body_push_uop),
          .body_done      (body_answer[g]),
          .ctl_push_valid (job_push_valid[g]),
          .ctl_push_ready (job_push_ready[g]),
          .ctl_push_uop   (job_push_uop[g*`BXM_DOUT_W+:`BXM_DOUT_W]),
          .ctl_push_cls   (job_push_cls[g*2+:2]),
          .ctl_done_valid (done_valid && (done_job == g)),
          .ctl_done_cls   (done_cls),
          .hdr_image      (job_hdr_image[g*512+:512]),
          .cpl_image      (job_cpl_image[g*96+:96]),
          .released       (wb_released[g]),
          .finished       (wb_finished[g])
      );

      always @(posedge clk) begin
        if (rst) begin
          mode_reg[g]      <= M_IDLE;
          pulsed_reg[g]    <= 1'b0;
          cpl_start_reg[g] <= 1'b0;
          killing_reg[g]   <= 1'b0;
        end else begin
          cpl_start_reg[g] <= 1'b0;
          if (fail) begin
            mode_reg[g]    <= M_KILL;
            pulsed_reg[g]  <= 1'b0;
            killing_reg[g] <= 1'b1;
          end else begin
            case (mode)
              M_IDLE: begin
                if (run_go[g]) begin
                  mode_reg[g] <= M_RUN;
                end
              end
              M_RUN: begin
                if (start_full) begin
                  mode_reg[g] <= M_WB;
                end
              end
              M_WB: begin
                if (wb_finished[g]) begin
                  mode_reg[g] <= M_IDLE;
                end
              end
              M_KILL: begin
                if (kill_valid_reg && (kill_job_reg == g)) begin
                  pulsed_reg[g] <= 1'b1;
                end
                if (kill_done) begin
                  mode_reg[g]      <= M_CPL;
                  cpl_start_reg[g] <= 1'b1;
                  killing_reg[g]   <= 1'b0;
                end
              end
              default: begin
                if (wb_finished[g]) begin
                  mode_reg[g] <= M_IDLE;
                end
              end
            endcase
          end
        end
      end
    end
  endgenerate

  // One kill at a time as in bxm_cmd_issue, each pulse only after the
  // previous kill was acknowledged
  reg kill_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      kill_valid_reg <= 1'b0;
      kill_job_reg   <= 1'b0;
      kill_busy_reg  <= 1'b0;
    end else begin
      kill_valid_reg <= 1'b0;
      if (!kill_busy_reg && (kill_wanted != 2'b00)) begin
        kill_valid_reg <= 1'b1;
        kill_busy_reg  <= 1'b1;
        kill_job_reg   <= (kill_wanted == 2'b11) ? kill_pick : kill_wanted[1];
      end else if (g_job[0].kill_done || g_job[1].kill_done) begin
        kill_busy_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Watched completions
  // ==========================================================================
  // Each watch holds a credit of own cycles, BASE - 1 at the event. An own
  // cycle takes one and a control write taken into the queue ahead of the
  // completion adds two, so a credit of zero means BASE + 2A is passed.
  // Address bit 0 of a rejected completion marks the watched command.
  reg reject_watch_reg;
  reg reject_pushed_reg;
  reg [7:0] reject_credit_reg;
  reg [7:0] reject_own_reg;
  reg [3:0] reject_ahead_reg;

  wire ctl_push = (rej_ctl_valid && rej_ctl_ready) || ((job_push_valid & job_push_ready) != 2'b00);
  wire reject_push = rej_ctl_valid && rej_ctl_ready && rej_ctl_uop[ADDR_LSB];
  wire reject_cpl = dctl_issue && head_free && dctl_uop[ADDR_LSB];
  wire reject_pick = verdict_in && !verdict_held_reg && verdict_watch && !reject_watch_reg;
  wire reject_first = verdict_in && rej_push_ready && verdict_cq[0];
  wire reject_pass = ctl_push && !reject_push && !reject_pushed_reg;

  always @(*) begin
    if (!rst && verdict_in && !verdict_held_reg) begin
      assume (verdict_cq[0] == reject_pick);
    end
  end

  // The credit saturates at 255. A step below zero is never reached
  // unchecked, because the bound fails at zero.
  function automatic [7:0] credit_step(input [7:0] credit, input own, input pass);
    reg [8:0] sum;
    begin
      sum = {1'b0, credit} - {8'd0, own} + (pass ? 9'd2 : 9'd0);
      credit_step = sum[8] ? 8'hFF : sum[7:0];
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      reject_watch_reg <= 1'b0;
    end else if (reject_first) begin
      reject_watch_reg  <= 1'b1;
      reject_pushed_reg <= 1'b0;
      reject_credit_reg <= REJECT_BASE - 1;
      reject_own_reg    <= 8'd1;
      reject_ahead_reg  <= 4'd0;
    end else if (reject_watch_reg) begin
      reject_watch_reg <= !reject_cpl;
      if (reject_push) begin
        reject_pushed_reg <= 1'b1;
      end
      if (reject_pass && (reject_ahead_reg != 4'hF)) begin
        reject_ahead_reg <= reject_ahead_reg + 4'd1;
      end
      reject_credit_reg <= credit_step(reject_credit_reg, !dma_wait, reject_pass);
      if (!dma_wait && (reject_own_reg != 8'hFF)) begin
        reject_own_reg <= reject_own_reg + 8'd1;
      end
    end
  end

  wire [1:0] job_cpl;
  wire [1:0] header_late;
  wire [1:0] body_late;
  wire [1:0] kill_late;
  wire [1:0] header_start;
  wire [1:0] kill_done_cpl;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_watch
      wire header_in = done_valid && (done_job == g) && (done_cls == `BXM_WCLS_HDR);
      wire kill_in = g_job[g].kill_done;
      wire body_in = body_answer[g] && (g_job[g].u_wb.state_reg == WB_BWAIT) &&
          (g_job[g].u_wb.answered_reg + 5'd1 == g_job[g].u_wb.lp_total) && (mode_reg[g] == M_WB) && !g_job[g].fail;
      reg header_watch_reg;
      reg kill_watch_reg;
      reg body_watch_reg;
      wire [1:0] own_cls = body_watch_reg ? `BXM_WCLS_HDR : `BXM_WCLS_CPL;
      wire own_push = job_push_valid[g] && job_push_ready[g] && (job_push_cls[g*2+:2] == own_cls);
      reg pushed_reg;
      reg passed_reg;
      reg [3:0] ahead_reg;
      reg [7:0] credit_reg;
      reg [7:0] own_reg;
      wire pass = ctl_push && !own_push && !pushed_reg;

      assign job_cpl[g] = dctl_issue && !head_free && (head_job == g) && (head_cls == `BXM_WCLS_CPL);
      assign header_late[g] = header_watch_reg && (credit_reg == 8'd0);
      assign body_late[g] = body_watch_reg && (credit_reg == 8'd0);
      assign kill_late[g] = kill_watch_reg && (credit_reg == 8'd0);
      assign header_start[g] = header_in;
      assign kill_done_cpl[g] = kill_watch_reg && job_cpl[g] && passed_reg;

      // Control writes taken by bxm_dma between the job's header and its
      // completion, which bound the other control writes seen on AW there
      wire header_issue = dctl_issue && !head_free && (head_job == g) && (head_cls == `BXM_WCLS_HDR);
      reg taken_watch_reg;
      reg [3:0] taken_reg;

      always @(posedge clk) begin
        if (rst) begin
          taken_watch_reg <= 1'b0;
        end else if (header_issue) begin
          taken_watch_reg <= 1'b1;
          taken_reg       <= 4'd0;
        end else if (taken_watch_reg) begin
          if (job_cpl[g] || g_job[g].fail || (mode_reg[g] == M_KILL)) begin
            taken_watch_reg <= 1'b0;
          end else if (dctl_issue && (taken_reg != 4'hF)) begin
            taken_reg <= taken_reg + 4'd1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          header_watch_reg <= 1'b0;
          kill_watch_reg   <= 1'b0;
          body_watch_reg   <= 1'b0;
        end else begin
          if (header_in || kill_in || body_in) begin
            header_watch_reg <= header_in && (mode_reg[g] == M_WB) && !g_job[g].fail;
            kill_watch_reg <= kill_in;
            body_watch_reg <= body_in;
            pushed_reg <= 1'b0;
            passed_reg <= 1'b0;
            ahead_reg <= 4'd0;
            credit_reg <= header_in ? HEADER_BASE - 1 : body_in ? BODY_BASE - 1 : KILL_BASE - 1;
            own_reg <= 8'd1;
          end else begin
            if (job_cpl[g] || g_job[g].fail) begin
              header_watch_reg <= 1'b0;
            end
            if (header_issue || g_job[g].fail) begin
              body_watch_reg <= 1'b0;
            end
            if (job_cpl[g]) begin
              kill_watch_reg <= 1'b0;
            end
            if (own_push) begin
              pushed_reg <= 1'b1;
            end
            if (pass) begin
              passed_reg <= 1'b1;
            end
            if (pass && (ahead_reg != 4'hF)) begin
              ahead_reg <= ahead_reg + 4'd1;
            end
            credit_reg <= credit_step(credit_reg, !dma_wait, pass);
            if (!dma_wait && (own_reg != 8'hFF)) begin
              own_reg <= own_reg + 8'd1;
            end
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_reject_cpl_bound :
  assert property (@(posedge clk) rst || !reject_watch_reg || (reject_credit_reg != 8'd0));

  a_reject_ahead :
  assert property (@(posedge clk) rst || !reject_watch_reg || (reject_ahead_reg <= REJECT_A));

  a_reject_cpl_fixed :
  assert property (@(posedge clk) rst || !reject_watch_reg || (reject_own_reg < REJECT_BASE + 2 * REJECT_A));

  a_header_cpl_bound :
  assert property (@(posedge clk) rst || (header_late == 2'b00));

  a_kill_cpl_bound :
  assert property (@(posedge clk) rst || (kill_late == 2'b00));

  a_body_hdr_bound :
  assert property (@(posedge clk) rst || (body_late == 2'b00));

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_prop
      a_header_ahead :
      assert property (@(posedge clk) rst || !g_watch[g].header_watch_reg || (g_watch[g].ahead_reg <= HEADER_A));

      a_header_cpl_fixed :
      assert property (@(posedge clk) rst || !g_watch[g].header_watch_reg ||
          (g_watch[g].own_reg < HEADER_BASE + 2 * HEADER_A));

      a_body_ahead :
      assert property (@(posedge clk) rst || !g_watch[g].body_watch_reg || (g_watch[g].ahead_reg <= BODY_A));

      a_body_hdr_fixed :
      assert property (@(posedge clk) rst || !g_watch[g].body_watch_reg ||
          (g_watch[g].own_reg < BODY_BASE + 2 * BODY_A));

      a_kill_ahead :
      assert property (@(posedge clk) rst || !g_watch[g].kill_watch_reg || (g_watch[g].ahead_reg <= KILL_A));

      a_kill_cpl_fixed :
      assert property (@(posedge clk) rst || !g_watch[g].kill_watch_reg ||
          (g_watch[g].own_reg < KILL_BASE + 2 * KILL_A));

      // Control writes issued on AW between the job's header and completion
      a_header_taken :
      assert property (@(posedge clk) rst || !g_watch[g].taken_watch_reg || (g_watch[g].taken_reg <= HEADER_AW));
    end
  endgenerate

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Each watch keeps a credit above the own cycles its completion can still
  // need, and the models of bxm_dma and of the jobs agree with the queue.

  wire [1:0] pending_count = u_ctl.u_q_dctl.count_reg;
  wire       pending_rd = u_ctl.u_q_dctl.rd_ptr_reg;
  wire       pending_wr = u_ctl.u_q_dctl.wr_ptr_reg;
  wire       head_seen = u_ctl.u_q_dctl.seen_reg;
  wire [1:0] pending_killed = u_ctl.u_q_dctl.killed_reg;
  wire [1:0] pending_job = u_ctl.u_q_dctl.job_reg;
  wire [1:0] pending_free = u_ctl.u_q_dctl.free_reg;
  wire [1:0] pending_cls                                [0:1];
  wire [1:0] pending_mark;
  wire [1:0] pending_valid;
  wire [2:0] tracked_count = u_ctl.u_q_dctl.t_count_reg;
  wire [3:0] tracked_dead = u_ctl.u_q_dctl.t_dead_reg;
  wire [3:0] tracked_done = u_ctl.u_q_dctl.t_done_reg;
  wire [3:0] tracked_job = u_ctl.u_q_dctl.t_job_reg;
  wire [3:0] tracked_free = u_ctl.u_q_dctl.t_free_reg;
  wire [1:0] tracked_cls                                [0:3];
  wire [2:0] reject_wr = u_reject.wr_ptr_reg;
  wire [2:0] reject_sent = u_reject.sent_ptr_reg;
  wire [2:0] reject_issue = u_reject.issue_ptr_reg;
  wire [2:0] reject_rd = u_reject.rd_ptr_reg;
  wire [3:0] reject_mark;
  wire [3:0] wb_state                                   [0:1];
  wire [1:0] wb_settle                                  [0:1];

  assign pending_cls[0] = u_ctl.u_q_dctl.cls_reg[0];
  assign pending_cls[1] = u_ctl.u_q_dctl.cls_reg[1];
  assign pending_mark[0] = u_ctl.u_q_dctl.data_reg[0][ADDR_LSB];
  assign pending_mark[1] = u_ctl.u_q_dctl.data_reg[1][ADDR_LSB];
  assign pending_valid[0] = (pending_count == 2'd2) || ((pending_count == 2'd1) && (pending_rd == 1'b0));
  assign pending_valid[1] = (pending_count == 2'd2) || ((pending_count == 2'd1) && (pending_rd == 1'b1));
  assign tracked_cls[0] = u_ctl.u_q_dctl.t_cls_reg[0];
  assign tracked_cls[1] = u_ctl.u_q_dctl.t_cls_reg[1];
  assign tracked_cls[2] = u_ctl.u_q_dctl.t_cls_reg[2];
  assign tracked_cls[3] = u_ctl.u_q_dctl.t_cls_reg[3];
  assign reject_mark[0] = u_reject.cq_addr_reg[0][0];
  assign reject_mark[1] = u_reject.cq_addr_reg[1][0];
  assign reject_mark[2] = u_reject.cq_addr_reg[2][0];
  assign reject_mark[3] = u_reject.cq_addr_reg[3][0];
  assign wb_state[0] = g_job[0].u_wb.state_reg;
  assign wb_state[1] = g_job[1].u_wb.state_reg;
  assign wb_settle[0] = g_job[0].u_wb.settle_reg;
  assign wb_settle[1] = g_job[1].u_wb.settle_reg;

  // Live tracker entries, compacted
  reg [3:0] live_valid;
  reg [3:0] live_job;
  reg [3:0] live_free;
  reg [1:0] live_cls[0:3];
  reg [2:0] live_fill;
  integer ci;

  always @(*) begin
    live_valid = 4'd0;
    live_job   = 4'd0;
    live_free  = 4'd0;
    live_fill  = 3'd0;
    for (ci = 0; ci < 4; ci = ci + 1) begin
      live_cls[ci] = 2'd0;
    end
    for (ci = 0; ci < 4; ci = ci + 1) begin
      if ((ci < tracked_count) && !tracked_dead[ci]) begin
        live_valid[live_fill[1:0]] = 1'b1;
        live_job[live_fill[1:0]]   = tracked_job[ci];
        live_free[live_fill[1:0]]  = tracked_free[ci];
        live_cls[live_fill[1:0]]   = tracked_cls[ci];
        live_fill                  = live_fill + 3'd1;
      end
    end
  end

  // Entries per owner in the pending queue and the model tracker
  reg     [2:0] pending_free_count;
  reg     [2:0] model_free_count;
  reg     [2:0] own_count          [0:1];
  reg     [2:0] own_pending        [0:1];
  reg           own_cpl_pending    [0:1];
  reg           own_cpl_place      [0:1];
  reg           own_hdr_pending    [0:1];
  reg           own_place          [0:1];
  reg           own_wrong_class    [0:1];
  reg     [1:0] own_class          [0:1];
  reg     [1:0] mark_pending;
  reg           mark_place;
  reg     [2:0] mark_unsent;
  reg     [1:0] mark_offset;
  reg     [2:0] unsent;
  reg     [2:0] unissued;
  reg     [2:0] unanswered;
  integer       oi;
  integer       oj;

  always @(*) begin
    pending_free_count = 3'd0;
    model_free_count = 3'd0;
    mark_pending = 2'd0;
    mark_place = 1'b0;
    for (oi = 0; oi < 2; oi = oi + 1) begin
      if (pending_valid[oi] && pending_free[oi]) begin
        pending_free_count = pending_free_count + 3'd1;
        if (pending_mark[oi]) begin
          mark_pending = mark_pending + 2'd1;
          mark_place   = (oi[0] != pending_rd);
        end
      end
    end
    for (oi = 0; oi < 4; oi = oi + 1) begin
      if (t_valid_reg[oi] && t_free_reg[oi]) begin
        model_free_count = model_free_count + 3'd1;
      end
    end
    for (oj = 0; oj < 2; oj = oj + 1) begin
      own_count[oj] = 3'd0;
      own_pending[oj] = 3'd0;
      own_cpl_pending[oj] = 1'b0;
      own_cpl_place[oj] = 1'b0;
      own_hdr_pending[oj] = 1'b0;
      own_place[oj] = 1'b0;
      own_wrong_class[oj] = 1'b0;
      own_class[oj]       = (wb_state[oj] == WB_ZWAIT) ? `BXM_WCLS_ZHDR :
          (wb_state[oj] == WB_HWAIT) ? `BXM_WCLS_HDR : `BXM_WCLS_CPL;
      for (oi = 0; oi < 2; oi = oi + 1) begin
        if (pending_valid[oi] && !pending_free[oi] && !pending_killed[oi] && (pending_job[oi] == oj[0])) begin
          own_count[oj]       = own_count[oj] + 3'd1;
          own_pending[oj]     = own_pending[oj] + 3'd1;
          own_wrong_class[oj] = own_wrong_class[oj] || (pending_cls[oi] != own_class[oj]);
          own_place[oj]       = (oi[0] != pending_rd);
          if (pending_cls[oi] == `BXM_WCLS_HDR) begin
            own_hdr_pending[oj] = 1'b1;
          end
          if (pending_cls[oi] == `BXM_WCLS_CPL) begin
            own_cpl_pending[oj] = 1'b1;
            own_cpl_place[oj]   = (oi[0] != pending_rd);
          end
        end
      end
      for (oi = 0; oi < 4; oi = oi + 1) begin
        if (t_valid_reg[oi] && !t_free_reg[oi] && (t_job_reg[oi] == oj[0])) begin
          own_count[oj] = own_count[oj] + 3'd1;
          own_wrong_class[oj] = own_wrong_class[oj] || (live_cls[oi] != own_class[oj]);
        end
      end
    end
    unsent      = reject_wr - reject_sent;
    unissued    = reject_sent - reject_issue;
    unanswered  = reject_issue - reject_rd;
    mark_unsent = 3'd0;
    mark_offset = 2'd0;
    for (oi = 0; oi < 4; oi = oi + 1) begin
      if (({1'b0, oi[1:0] - reject_sent[1:0]} < unsent) && reject_mark[oi]) begin
        mark_unsent = mark_unsent + 3'd1;
        mark_offset = oi[1:0] - reject_sent[1:0];
      end
    end
  end

  // Own cycles left to the issue of a completion, by where it stands. The
  // head is offered once seen, and each write ahead costs two cycles. A held
  // verdict needs one more cycle to enter the reject queue, and a second one
  // while a write is pending, because that write can leave in the same cycle.
  wire [4:0] left_queued_head = head_seen ? 5'd0 : 5'd1;
  wire [4:0] left_queued_back = head_seen ? 5'd2 : 5'd3;
  wire [4:0] left_unqueued = (pending_count == 2'd0) ? 5'd2 : {2'd0, pending_count, 1'b0} + 5'd1 - {4'd0, head_seen};

  // Control queue and tracker
  a_state_queue_count :
  assert property (@(posedge clk) rst || ((pending_count <= 2'd2) && (pending_wr == (pending_rd ^ pending_count[0]))));

  a_state_queue_seen :
  assert property (@(posedge clk) rst || (pending_count != 2'd0) || !head_seen);

  a_state_track_count :
  assert property (@(posedge clk) rst || ((tracked_count <= 3'd4) && (tracked_done == 4'd0)));

  a_state_track_model :
  assert property (@(posedge clk) rst || ((live_valid == t_valid_reg) &&
      ((live_job & live_valid) == (t_job_reg & t_valid_reg)) && ((live_free & live_valid) == (t_free_reg & t_valid_reg))));

  a_state_model_compact :
  assert property (@(posedge clk) rst || (t_valid_reg == 4'b0000) || (t_valid_reg == 4'b0001) ||
      (t_valid_reg == 4'b0011) || (t_valid_reg == 4'b0111) || (t_valid_reg == 4'b1111));

  a_state_free_pending :
  assert property (@(posedge clk) rst ||
      ((!pending_valid[0] || !pending_free[0] || (!pending_killed[0] && (pending_cls[0] == `BXM_WCLS_CPL) && !pending_job[0])) &&
       (!pending_valid[1] || !pending_free[1] || (!pending_killed[1] && (pending_cls[1] == `BXM_WCLS_CPL) && !pending_job[1]))));

  // Reject queue against the control queue
  a_state_reject_pointers :
  assert property (@(posedge clk) rst || ({1'b0, unsent} + {1'b0, unissued} + {1'b0, unanswered} <= 4'd4));

  a_state_reject_pending :
  assert property (@(posedge clk) rst || ((unissued == pending_free_count) && (unanswered == model_free_count)));

  // Round-robin turn, and the sources asked before each one
  wire [2:0] turn = u_ctl.turn_reg;
  wire [1:0] turn_index = turn[1] ? 2'd1 : turn[2] ? 2'd2 : 2'd0;

  function automatic [1:0] sources_before(input [1:0] first, input [1:0] source);
    sources_before = (source >= first) ? source - first : source + 2'd3 - first;
  endfunction

  wire [1:0] before_reject = sources_before(turn_index, 2'd0);

  a_state_turn :
  assert property (@(posedge clk) rst || (turn == 3'b001) || (turn == 3'b010) || (turn == 3'b100));

  // Job model against its write-back unit
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_inv
      wire [2:0] mode = mode_reg[g];
      wire [3:0] state = wb_state[g];
      wire waiting = (state == WB_ZWAIT) || (state == WB_HWAIT) || (state == WB_CWAIT);
      wire idle = (state == WB_IDLE);
      wire done = g_job[g].u_wb.finished_reg;
      wire released = g_job[g].u_wb.released_reg;
      wire pulse_here = kill_valid_reg && (kill_job_reg == g);
      wire [4:0] left_own = own_place[g] ? left_queued_back : left_queued_head;
      wire [4:0] left = ((state == WB_HSETTLE) ? {3'd0, wb_settle[g]} + left_unqueued :
          ((state == WB_CPL) || (state == WB_HDR)) ? left_unqueued :
          ((state == WB_CWAIT) || (state == WB_HWAIT)) ? left_own : 5'd1 + left_unqueued);
      wire any_watch = g_watch[g].header_watch_reg || g_watch[g].kill_watch_reg || g_watch[g].body_watch_reg;

      a_state_mode :
      assert property (@(posedge clk) rst || ((mode <= M_CPL) && (killing_reg[g] == (mode == M_KILL)) &&
          (state <= WB_CWAIT)));

      a_state_mode_idle :
      assert property (@(posedge clk) rst || !((mode == M_IDLE) || (mode == M_RUN)) ||
          (idle && !done && !cpl_start_reg[g]));

      a_state_mode_wb :
      assert property (@(posedge clk) rst || (mode != M_WB) || ((!idle || done) && !cpl_start_reg[g] &&
          (released == ((state == WB_CPL) || (state == WB_CWAIT) || done))));

      a_state_mode_cpl :
      assert property (@(posedge clk) rst || (mode != M_CPL) ||
          ((idle && (cpl_start_reg[g] || done)) || (state == WB_CPL) || (state == WB_CWAIT)));

      a_state_start :
      assert property (@(posedge clk) rst || !cpl_start_reg[g] || ((mode == M_CPL) && idle && !done));

      a_state_done :
      assert property (@(posedge clk) rst || !done || idle);

      a_state_settle :
      assert property (@(posedge clk) rst || (state != WB_HSETTLE) || (wb_settle[g] == 2'd1) ||
          (wb_settle[g] == 2'd2));

      a_state_kill_mode :
      assert property (@(posedge clk) rst || (mode != M_KILL) || !(pulsed_reg[g] || pulse_here) ||
          (idle && !done && (own_count[g] == 3'd0 || !pulsed_reg[g])));

      a_state_kill_pulse :
      assert property (@(posedge clk) rst || !pulse_here || ((mode == M_KILL) && !pulsed_reg[g]));

      a_state_entries :
      assert property (@(posedge clk) rst || (mode == M_KILL) ||
          (own_count[g] == (waiting ? 3'd1 : 3'd0)));

      a_state_entry_class :
      assert property (@(posedge clk) rst || (mode == M_KILL) || !own_wrong_class[g]);

      a_state_entries_kill :
      assert property (@(posedge clk) rst || (mode != M_KILL) || (own_count[g] <= 3'd1));

      a_state_cwait :
      assert property (@(posedge clk) rst || (mode == M_KILL) || (state != WB_CWAIT) ||
          (own_pending[g] == 3'd0) || own_cpl_pending[g]);

      a_state_watch :
      assert property (@(posedge clk) rst || ({2'd0, g_watch[g].header_watch_reg} + {2'd0, g_watch[g].kill_watch_reg} +
          {2'd0, g_watch[g].body_watch_reg} <= 3'd1));

      a_state_body_watch :
      assert property (@(posedge clk) rst || !g_watch[g].body_watch_reg || ((mode == M_WB) && !released &&
          (((state == WB_BWAIT) && (g_job[g].u_wb.answered_reg == g_job[g].u_wb.lp_total)) || (state == WB_HDR) ||
           ((state == WB_HWAIT) && own_hdr_pending[g]))));

      a_state_header_watch :
      assert property (@(posedge clk) rst || !g_watch[g].header_watch_reg || ((mode == M_WB) &&
          ((state == WB_HSETTLE) || (state == WB_CPL) || ((state == WB_CWAIT) && own_cpl_pending[g]))));

      a_state_kill_watch :
      assert property (@(posedge clk) rst || !g_watch[g].kill_watch_reg || ((mode == M_CPL) &&
          ((idle && cpl_start_reg[g]) || (state == WB_CPL) || ((state == WB_CWAIT) && own_cpl_pending[g]))));

      a_state_pushed :
      assert property (@(posedge clk) rst || !any_watch ||
          (g_watch[g].pushed_reg == ((state == WB_CWAIT) || (state == WB_HWAIT))));

      a_state_credit :
      assert property (@(posedge clk) rst || !any_watch || ({3'd0, g_watch[g].credit_reg} > {6'd0, left}));

      // Own cycles against the credit
      wire [7:0] base = g_watch[g].header_watch_reg ? HEADER_BASE : g_watch[g].body_watch_reg ? BODY_BASE : KILL_BASE;
      wire [3:0] ahead = g_watch[g].ahead_reg;
      wire [1:0] before_own = sources_before(turn_index, g + 1);
      wire [4:0] ahead_turn = {1'b0, ahead} + {3'd0, before_own};

      a_state_own :
      assert property (@(posedge clk) rst || !any_watch ||
          ({1'b0, g_watch[g].own_reg} + {1'b0, g_watch[g].credit_reg} == {1'b0, base} + 2 * {5'd0, ahead}));

      // A job's completion is offered after the header's settling cycles or
      // the start cycle, and a write taken in one of them moves the turn
      // past its own source
      a_state_header_turn :
      assert property (@(posedge clk) rst || !g_watch[g].header_watch_reg || g_watch[g].pushed_reg ||
          (((state != WB_HSETTLE) || (wb_settle[g] != 2'd2) || (ahead == 4'd0)) &&
           ((state != WB_HSETTLE) || (wb_settle[g] != 2'd1) || ((ahead <= 4'd1) && (ahead_turn <= 5'd2))) &&
           ((state != WB_CPL) || (ahead_turn <= HEADER_A))));

      a_state_body_turn :
      assert property (@(posedge clk) rst || !g_watch[g].body_watch_reg || g_watch[g].pushed_reg ||
          (((state != WB_BWAIT) || (ahead == 4'd0)) && ((state != WB_HDR) || (ahead_turn <= BODY_A))));

      a_state_kill_turn :
      assert property (@(posedge clk) rst || !g_watch[g].kill_watch_reg || g_watch[g].pushed_reg ||
          ((!idle || (ahead == 4'd0)) && ((state != WB_CPL) || (ahead_turn <= KILL_A))));

      // Writes taken since the header: those behind it in the tracker while
      // it waits, then at most the queue and A
      reg     [2:0] header_index;
      reg           header_tracked;
      integer       hi;

      always @(*) begin
        header_index   = 3'd0;
        header_tracked = 1'b0;
        for (hi = 0; hi < 4; hi = hi + 1) begin
          if ((hi < tracked_count) && !tracked_free[hi] && (tracked_job[hi] == g) && !tracked_dead[hi] &&
              (tracked_cls[hi] == `BXM_WCLS_HDR)) begin
            header_index   = hi[2:0];
            header_tracked = 1'b1;
          end
        end
      end

      wire [3:0] taken = g_watch[g].taken_reg;

      a_state_taken :
      assert property (@(posedge clk) rst || !g_watch[g].taken_watch_reg ||
          ((mode == M_KILL) && (taken <= HEADER_AW)) || ((mode == M_WB) &&
          (((state == WB_HWAIT) && header_tracked && ({1'b0, taken} == {2'd0, tracked_count} - 5'd1 - {2'd0, header_index})) ||
           (((state == WB_HSETTLE) || (state == WB_CPL)) && g_watch[g].header_watch_reg &&
            ({2'd0, taken} + {4'd0, pending_count} + HEADER_A - {2'd0, ahead} <= HEADER_AW) && (ahead <= HEADER_A)) ||
           ((state == WB_CWAIT) && g_watch[g].header_watch_reg && own_cpl_pending[g] &&
            ({1'b0, taken} + {4'd0, own_cpl_place[g]} <= HEADER_AW)))));
    end
  endgenerate

  // One kill at a time
  a_state_kill_busy :
  assert property (@(posedge clk) rst || (kill_busy_reg == (kill_valid_reg ||
      ((g_job[0].mode == M_KILL) && pulsed_reg[0]) || ((g_job[1].mode == M_KILL) && pulsed_reg[1]))));

  a_state_kill_one :
  assert property (@(posedge clk) rst || !(((g_job[0].mode == M_KILL) && (pulsed_reg[0] || (kill_valid_reg && !kill_job_reg))) &&
      ((g_job[1].mode == M_KILL) && (pulsed_reg[1] || (kill_valid_reg && kill_job_reg)))));

  // Watched rejected command
  wire mark_held = verdict_held_reg && verdict_mark_reg;
  wire [4:0] reject_left = (mark_pending != 2'd0) ? (mark_place ? left_queued_back : left_queued_head) : left_unqueued;

  a_state_reject_marks :
  assert property (@(posedge clk) rst || (reject_watch_reg ?
      (!mark_held && ({1'b0, mark_pending} + mark_unsent == 3'd1)) :
      ((mark_pending == 2'd0) && (mark_unsent == 3'd0))));

  a_state_reject_pushed :
  assert property (@(posedge clk) rst || !reject_watch_reg || (reject_pushed_reg == (mark_pending != 2'd0)));

  // Each rejected completion still to leave ahead of the watched one, and
  // the watched one itself, can follow one write of each job
  a_state_reject_turn :
  assert property (@(posedge clk) rst || !reject_watch_reg || reject_pushed_reg ||
      ({2'd0, reject_ahead_reg} + 6'd3 * {4'd0, mark_offset} + {4'd0, before_reject} <= REJECT_A));

  a_state_reject_own :
  assert property (@(posedge clk) rst || !reject_watch_reg ||
      ({1'b0, reject_own_reg} + {1'b0, reject_credit_reg} == REJECT_BASE + 2 * {5'd0, reject_ahead_reg}));

  a_state_reject_credit :
  assert property (@(posedge clk) rst || !reject_watch_reg ||
      ({3'd0, reject_credit_reg} > {6'd0, reject_left}));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_reject_behind :
  cover property (@(posedge clk) !rst && reject_watch_reg && reject_cpl && (reject_ahead_reg != 4'd0));

  c_header_response :
  cover property (@(posedge clk) !rst && (header_start != 2'b00));

  c_kill_behind :
  cover property (@(posedge clk) !rst && (kill_done_cpl != 2'b00));

  c_header_most :
  cover property (@(posedge clk) !rst && g_watch[0].header_watch_reg && job_cpl[0] && (g_watch[0].ahead_reg == HEADER_A));

  c_body_most :
  cover property (@(posedge clk) !rst && g_watch[1].body_watch_reg && g_watch[1].header_issue &&
      (g_watch[1].ahead_reg == BODY_A));

  c_kill_most :
  cover property (@(posedge clk) !rst && g_watch[1].kill_watch_reg && job_cpl[1] && (g_watch[1].ahead_reg == KILL_A));

  wire unused_ports = ^{
    rej_idle, dctl_data, cpl_valid, cpl_ring, err_count_valid, err_count_code, verdict_cq[AW-1:1],
    g_job[0].body_push_valid, g_job[0].body_push_uop, g_job[1].body_push_valid, g_job[1].body_push_uop
  };

endmodule
