// ============================================================================
// bxm_cmd_cpl_sva.sv : completion bounds and control queue state
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

// ============================================================================
// Completion writes, verdict or job end to the control queue of bxm_dma
// ============================================================================
module bxm_cmd_cpl_sva #(
    parameter int REJECT_BASE = 8,
    parameter int HEADER_BASE = 9,
    parameter int KILL_BASE   = 8,
    parameter int BODY_BASE   = 8,
    parameter int REJECT_A    = 11,
    parameter int HEADER_A    = 3,
    parameter int KILL_A      = 2,
    parameter int BODY_A      = 2,
    parameter int HEADER_AW   = 8
) (
    input logic       clk,
    input logic       rst,
    input logic       srst_req,
    input logic       reject_valid,
    input logic       reject_ready,
    input logic       rej_push_valid,
    input logic       rej_push_ready,
    input logic [1:0] ctl_push_valid,
    input logic [1:0] ctl_push_ready,
    input logic [1:0] ctl_push_cls  [2],
    input logic       dctl_valid,
    input logic       dctl_ready,
    input logic       dctl_done,
    input logic       dctl_head_free,
    input logic       dctl_head_job,
    input logic [1:0] dctl_head_cls,
    input logic       ctl_done_valid,
    input logic       ctl_done_job,
    input logic [1:0] ctl_done_cls,
    input logic       kill_valid,
    input logic       kill_job,
    input logic [1:0] job_killing,
    input logic [1:0] kill_done,
    input logic [1:0] body_done,
    input logic [1:0] body_last,
    input logic [2:0] reject_wr,
    input logic [2:0] reject_sent,
    input logic [2:0] reject_issue,
    input logic [2:0] reject_rd,
    input logic [1:0] pend_count,
    input logic       pend_rd,
    input logic [1:0] pend_free,
    input logic [2:0] track_count,
    input logic [3:0] track_dead,
    input logic [3:0] track_free,
    input logic [3:0] track_job
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  typedef struct {
    int own;
    int ahead;
    bit pushed;
  } watch_t;

  // Control writes tracked by the queue, as its tracker keeps them: a done
  // removes the oldest live write, and a killed write leaves once it is oldest
  logic [3:0] t_valid;
  logic [3:0] t_free;
  logic [3:0] t_job;
  logic [3:0] t_dead;
  wire        issue = dctl_valid && dctl_ready;

  always_ff @(posedge clk) begin
    logic [3:0] valid;
    logic [3:0] free;
    logic [3:0] job;
    logic [3:0] dead;
    int         count;
    int         live;
    if (rst) begin
      t_valid <= '0;
      t_dead  <= '0;
    end else begin
      valid = t_valid;
      free  = t_free;
      job   = t_job;
      dead  = t_dead;
      live  = -1;
      for (int i = 3; i >= 0; i--) begin
        if (valid[i] && !dead[i]) live = i;
      end
      if (dctl_done && live >= 0) begin
        for (int i = live; i < 3; i++) begin
          valid[i] = valid[i+1];
          free[i]  = free[i+1];
          job[i]   = job[i+1];
          dead[i]  = dead[i+1];
        end
        valid[3] = 1'b0;
      end else if (valid[0] && dead[0]) begin
        valid = valid >> 1;
        free  = free >> 1;
        job   = job >> 1;
        dead  = dead >> 1;
      end
      count = 0;
      for (int i = 0; i < 4; i++) count += valid[i];
      if (issue && count < 4) begin
        valid[count] = 1'b1;
        free[count]  = dctl_head_free;
        job[count]   = dctl_head_job;
        dead[count]  = 1'b0;
      end
      for (int i = 0; i < 4; i++) begin
        if (kill_valid && valid[i] && !free[i] && job[i] == kill_job) dead[i] = 1'b1;
      end
      t_valid <= valid;
      t_free  <= free;
      t_job   <= job;
      t_dead  <= dead;
    end
  end

  // Tracker of the queue against the model, entry by entry
  logic track_match;
  int   pend_free_count;
  int   live_free_count;

  always_comb begin
    track_match     = 1'b1;
    live_free_count = 0;
    for (int i = 0; i < 4; i++) begin
      if (t_valid[i] != (i < track_count)) track_match = 1'b0;
      if (t_valid[i] && (t_dead[i] != track_dead[i] || t_free[i] != track_free[i] || t_job[i] != track_job[i])) begin
        track_match = 1'b0;
      end
      if (i < track_count && !track_dead[i] && track_free[i]) live_free_count++;
    end
    pend_free_count = 0;
    for (int i = 0; i < 2; i++) begin
      if ((pend_count == 2 || (pend_count == 1 && i == int'(pend_rd))) && pend_free[i])
        pend_free_count++;
    end
  end

  a_state_track_model :
  assert property (track_match);

  // Rejected completions pushed and not issued are the free pending writes,
  // and those issued and not answered the free tracked ones
  a_state_reject_pending :
  assert property (3'(reject_sent - reject_issue) == pend_free_count &&
                   3'(reject_issue - reject_rd) == live_free_count);

  // An aborted job's queued writes are held until its kill pulse drops them
  logic [1:0] pulsed;

  always_ff @(posedge clk) begin
    for (int j = 0; j < 2; j++) begin
      if (rst || !job_killing[j]) pulsed[j] <= 1'b0;
      else if (kill_valid && kill_job == j) pulsed[j] <= 1'b1;
    end
  end

  // Cycles in which the path waits for bxm_dma or for a kill pulse are not
  // counted
  wire dma_wait = (dctl_valid && !dctl_ready) || (t_valid == 4'hF) || ((job_killing & ~pulsed) != 2'b00);
  wire reject_push = rej_push_valid && rej_push_ready;
  wire [1:0] job_push = ctl_push_valid & ctl_push_ready;
  wire any_push = reject_push || (job_push != 2'b00);
  wire reject_cpl = issue && dctl_head_free;

  // Rejected commands in verdict order, from the reject queue's take
  watch_t reject_q[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      reject_q.delete();
    end else begin
      int first;
      first = -1;
      foreach (reject_q[i]) begin
        if (first < 0 && !reject_q[i].pushed) first = i;
      end
      foreach (reject_q[i]) begin
        if (!dma_wait) reject_q[i].own++;
        if (reject_push && i == first) reject_q[i].pushed = 1'b1;
        else if (any_push && !reject_q[i].pushed) reject_q[i].ahead++;
      end
      if (reject_cpl && reject_q.size() != 0) void'(reject_q.pop_front());
      if (reject_valid && reject_ready) begin
        reject_q.push_back('{own: 1, ahead: 0, pushed: 1'b0});
      end
    end
  end

  // The oldest rejected command is checked, since the queue issues in order
  wire reject_late = reject_q.size() != 0 && reject_q[0].own >= REJECT_BASE + 2 * reject_q[0].ahead;

  a_reject_cpl_bound :
  assert property (!reject_late);
  a_reject_cpl_known :
  assert property (reject_cpl |-> reject_q.size() != 0);
  a_reject_ahead :
  assert property (reject_q.size() != 0 |-> reject_q[0].ahead <= REJECT_A);
  a_reject_cpl_fixed :
  assert property (reject_q.size() != 0 |-> reject_q[0].own < REJECT_BASE + 2 * REJECT_A);

  // Jobs, from the header's response or the kill acknowledge
  wire [1:0] job_cpl;

  for (genvar j = 0; j < 2; j++) begin : g_job
    logic header_watch;
    logic kill_watch;
    watch_t w;
    wire own_push = job_push[j] && ctl_push_cls[j] == `BXM_WCLS_CPL;

    assign job_cpl[j] = issue && !dctl_head_free && dctl_head_job == j && dctl_head_cls == `BXM_WCLS_CPL;

    always_ff @(posedge clk) begin
      if (rst || srst_req) begin
        header_watch <= 1'b0;
        kill_watch   <= 1'b0;
      end else if (ctl_done_valid && ctl_done_job == j && ctl_done_cls == `BXM_WCLS_HDR || kill_done[j]) begin
        header_watch <= !kill_done[j];
        kill_watch   <= kill_done[j];
        w = '{own: 1, ahead: 0, pushed: 1'b0};
      end else begin
        if (job_cpl[j] || job_killing[j]) header_watch <= 1'b0;
        if (job_cpl[j]) kill_watch <= 1'b0;
        if (!dma_wait) w.own++;
        if (own_push) w.pushed = 1'b1;
        else if (any_push && !w.pushed) w.ahead++;
      end
    end

    a_header_cpl_bound :
    assert property (header_watch |-> w.own < HEADER_BASE + 2 * w.ahead);
    a_kill_cpl_bound :
    assert property (kill_watch |-> w.own < KILL_BASE + 2 * w.ahead);
    a_header_ahead :
    assert property (header_watch |-> w.ahead <= HEADER_A);
    a_kill_ahead :
    assert property (kill_watch |-> w.ahead <= KILL_A);
    a_header_cpl_fixed :
    assert property (header_watch |-> w.own < HEADER_BASE + 2 * HEADER_A);
    a_kill_cpl_fixed :
    assert property (kill_watch |-> w.own < KILL_BASE + 2 * KILL_A);

    // Control writes issued to bxm_dma between the header and the completion
    logic taken_watch;
    int taken;
    wire  header_issue = issue && !dctl_head_free && dctl_head_job == j && dctl_head_cls == `BXM_WCLS_HDR;

    always_ff @(posedge clk) begin
      if (rst || srst_req) begin
        taken_watch <= 1'b0;
      end else if (header_issue) begin
        taken_watch <= 1'b1;
        taken       <= 0;
      end else if (job_cpl[j] || job_killing[j]) begin
        taken_watch <= 1'b0;
      end else if (issue) begin
        taken <= taken + 1;
      end
    end

    a_header_taken :
    assert property (taken_watch |-> taken <= HEADER_AW);

    // Result header, from the write response of the last body write
    logic   body_watch;
    watch_t b;
    wire    hdr_push = job_push[j] && ctl_push_cls[j] == `BXM_WCLS_HDR;

    always_ff @(posedge clk) begin
      if (rst || srst_req) begin
        body_watch <= 1'b0;
      end else if (body_done[j] && body_last[j] && !job_killing[j]) begin
        body_watch <= 1'b1;
        b = '{own: 1, ahead: 0, pushed: 1'b0};
      end else begin
        if (header_issue || job_killing[j]) body_watch <= 1'b0;
        if (!dma_wait) b.own++;
        if (hdr_push) b.pushed = 1'b1;
        else if (any_push && !b.pushed) b.ahead++;
      end
    end

    a_body_hdr_bound :
    assert property (body_watch |-> b.own < BODY_BASE + 2 * b.ahead);
    a_body_ahead :
    assert property (body_watch |-> b.ahead <= BODY_A);
    a_body_hdr_fixed :
    assert property (body_watch |-> b.own < BODY_BASE + 2 * BODY_A);
  end

  c_reject_cpl_behind :
  cover property (reject_cpl && reject_q.size() != 0 && reject_q[0].ahead != 0);
  c_kill_cpl :
  cover property (g_job[0].kill_watch && job_cpl[0]);

endmodule

bind bxm_cmd bxm_cmd_cpl_sva u_cpl_sva (
    .*,
    .body_last({
      (g_job[1].u_job.u_wb.state_reg == 4'd4) &&
          (g_job[1].u_job.u_wb.answered_reg + 5'd1 == g_job[1].u_job.u_wb.lp_total),
      (g_job[0].u_job.u_wb.state_reg == 4'd4) &&
          (g_job[0].u_job.u_wb.answered_reg + 5'd1 == g_job[0].u_job.u_wb.lp_total)
    }),
    .reject_wr(u_reject.wr_ptr_reg),
    .reject_sent(u_reject.sent_ptr_reg),
    .reject_issue(u_reject.issue_ptr_reg),
    .reject_rd(u_reject.rd_ptr_reg),
    .pend_count(u_ctl.u_q_dctl.count_reg),
    .pend_rd(u_ctl.u_q_dctl.rd_ptr_reg),
    .pend_free(u_ctl.u_q_dctl.free_reg),
    .track_count(u_ctl.u_q_dctl.t_count_reg),
    .track_dead(u_ctl.u_q_dctl.t_dead_reg),
    .track_free(u_ctl.u_q_dctl.t_free_reg),
    .track_job(u_ctl.u_q_dctl.t_job_reg)
);

// ============================================================================
// Micro-op queue and tracker
// ============================================================================
module bxm_cmd_queue_sva #(
    parameter DEPTH  = 4,
    parameter TDEPTH = 8,
    parameter BUMP   = 1
) (
    input logic                                          clk,
    input logic                                          rst,
    input logic [((DEPTH <= 2) ? 1 : $clog2(DEPTH))-1:0] wr_ptr_reg,
    input logic [((DEPTH <= 2) ? 1 : $clog2(DEPTH))-1:0] rd_ptr_reg,
    input logic [  ((DEPTH <= 2) ? 1 : $clog2(DEPTH)):0] count_reg,
    input logic                                          seen_reg,
    input logic [                             DEPTH-1:0] free_reg,
    input logic [                             DEPTH-1:0] killed_reg,
    input logic [                  $clog2(TDEPTH+1)-1:0] t_count_reg,
    input logic [                            TDEPTH-1:0] t_done_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  logic pending_free_killed;

  always_comb begin
    pending_free_killed = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((i - int'(rd_ptr_reg) + DEPTH) % DEPTH < int'(count_reg) && free_reg[i] && killed_reg[i]) begin
        pending_free_killed = 1'b1;
      end
    end
  end

  a_state_queue_count :
  assert property (count_reg <= DEPTH && int'(wr_ptr_reg) == (int'(rd_ptr_reg) + int'(count_reg)) % DEPTH);
  a_state_queue_seen :
  assert property (seen_reg |-> count_reg != 0);
  a_state_track_count :
  assert property (t_count_reg <= TDEPTH && (BUMP != 0 || t_done_reg == '0));
  a_state_free_live :
  assert property (!pending_free_killed);

endmodule

bind bxm_cmd_queue bxm_cmd_queue_sva #(
    .DEPTH (DEPTH),
    .TDEPTH(TDEPTH),
    .BUMP  (BUMP)
) u_queue_sva (.*);
