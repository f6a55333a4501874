// ============================================================================
// bxm_cmd_sva.sv : handshake, kill and write-order checks for bxm_cmd
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_sva (
    input logic                   clk,
    input logic                   rst,
    input logic                   f_req_valid,
    input logic                   f_req_ready,
    input logic [`BXM_ADDR_W-1:0] f_req_addr,
    input logic                   c_req_valid,
    input logic                   c_req_ready,
    input logic [           14:0] c_req_addr,
    input logic                   din_valid,
    input logic                   din_ready,
    input logic [ `BXM_DIN_W-1:0] din_uop,
    input logic                   dout_valid,
    input logic                   dout_ready,
    input logic [`BXM_DOUT_W-1:0] dout_uop,
    input logic                   dctl_valid,
    input logic                   dctl_ready,
    input logic [`BXM_DOUT_W-1:0] dctl_uop,
    input logic [          511:0] dctl_data,
    input logic                   mmul_uop_valid,
    input logic                   mmul_uop_ready,
    input logic [ `BXM_UOP_W-1:0] mmul_uop,
    input logic                   ntt_uop_valid,
    input logic                   ntt_uop_ready,
    input logic [ `BXM_UOP_W-1:0] ntt_uop,
    input logic                   bconv_uop_valid,
    input logic                   bconv_uop_ready,
    input logic [ `BXM_UOP_W-1:0] bconv_uop,
    input logic                   sksc_uop_valid,
    input logic                   sksc_uop_ready,
    input logic [ `BXM_UOP_W-1:0] sksc_uop,
    input logic                   ksw_uop_valid,
    input logic                   ksw_uop_ready,
    input logic [ `BXM_UOP_W-1:0] ksw_uop,
    input logic                   auto_uop_valid,
    input logic                   auto_uop_ready,
    input logic [ `BXM_UOP_W-1:0] auto_uop,
    input logic                   scrub_valid,
    input logic                   scrub_ready,
    input logic [  `BXM_LP_W-1:0] scrub_lp,
    input logic [  `BXM_LP_W-1:0] scrub_count,
    input logic                   kill_valid,
    input logic                   kill_job,
    input logic                   ntt_kill_ack,
    input logic                   mmul_kill_ack,
    input logic                   bconv_kill_ack,
    input logic                   sksc_kill_ack,
    input logic                   ksw_kill_ack,
    input logic                   auto_kill_ack,
    input logic                   dma_kill_ack,
    input logic                   chk_start_valid,
    input logic                   chk_start_job,
    input logic                   chk_pass_valid,
    input logic                   chk_pass_job,
    input logic                   srst_quiet,
    input logic                   dma_idle,
    input logic                   cpl_valid,
    input logic [            1:0] dctl_head_cls,
    input logic                   front_idle
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // ==========================================================================
  // Handshakes hold their payload until taken
  // ==========================================================================
  a_fetch_hold :
  assert property (f_req_valid && !f_req_ready |=> f_req_valid && $stable(f_req_addr));
  a_const_hold :
  assert property (c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));
  // A queue withdraws an offered micro-op of a job in that job's kill cycle
  a_din_hold :
  assert property (din_valid && !din_ready |=> din_valid && $stable(
      din_uop
  ) || kill_valid && kill_job == $past(
      din_uop[`BXM_DIN_JOB]
  ));
  a_dout_hold :
  assert property (dout_valid && !dout_ready |=> dout_valid && $stable(
      dout_uop
  ) || kill_valid && kill_job == $past(
      dout_uop[`BXM_DOUT_JOB]
  ));
  a_dctl_hold :
  assert property (dctl_valid && !dctl_ready |=> dctl_valid && $stable(
      dctl_uop
  ) && $stable(
      dctl_data
  ) || kill_valid && kill_job == $past(
      dctl_uop[`BXM_DOUT_JOB]
  ));
  a_mmul_hold :
  assert property (mmul_uop_valid && !mmul_uop_ready |=> mmul_uop_valid && $stable(
      mmul_uop
  ) || kill_valid && kill_job == $past(
      mmul_uop[`BXM_UOP_JOB]
  ));
  a_ntt_hold :
  assert property (ntt_uop_valid && !ntt_uop_ready |=> ntt_uop_valid && $stable(
      ntt_uop
  ) || kill_valid && kill_job == $past(
      ntt_uop[`BXM_UOP_JOB]
  ));
  a_bconv_hold :
  assert property (bconv_uop_valid && !bconv_uop_ready |=> bconv_uop_valid && $stable(
      bconv_uop
  ) || kill_valid && kill_job == $past(
      bconv_uop[`BXM_UOP_JOB]
  ));
  a_sksc_hold :
  assert property (sksc_uop_valid && !sksc_uop_ready |=> sksc_uop_valid && $stable(
      sksc_uop
  ) || kill_valid && kill_job == $past(
      sksc_uop[`BXM_UOP_JOB]
  ));
  a_ksw_hold :
  assert property (ksw_uop_valid && !ksw_uop_ready |=> ksw_uop_valid && $stable(
      ksw_uop
  ) || kill_valid && kill_job == $past(
      ksw_uop[`BXM_UOP_JOB]
  ));
  a_auto_hold :
  assert property (auto_uop_valid && !auto_uop_ready |=> auto_uop_valid && $stable(
      auto_uop
  ) || kill_valid && kill_job == $past(
      auto_uop[`BXM_UOP_JOB]
  ));
  a_scrub_hold :
  assert property (scrub_valid && !scrub_ready |=> scrub_valid && $stable(
      scrub_lp
  ) && $stable(
      scrub_count
  ));

  // ==========================================================================
  // Kill bookkeeping, kept apart from the kill sequencer of the design
  // ==========================================================================
  logic [1:0] draining;
  logic [6:0] acks;
  logic [1:0] passed;
  logic [1:0] header_seen;

  wire din_issue = din_valid && din_ready;
  wire dout_issue = dout_valid && dout_ready;
  wire mmul_issue = mmul_uop_valid && mmul_uop_ready;
  wire ntt_issue = ntt_uop_valid && ntt_uop_ready;
  wire dctl_issue = dctl_valid && dctl_ready;
  wire dout_job = dout_uop[`BXM_DOUT_JOB];
  wire dctl_job = dctl_uop[`BXM_DOUT_JOB];
  wire dctl_free = dctl_uop[`BXM_DOUT_FREE];
  wire dout_body = dout_uop[`BXM_DOUT_KIND] == `BXM_DOUT_BODYLP;
  wire dctl_header = dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_HEADER;
  wire dctl_cpl = dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_CPL;
  wire [6:0] acks_in = {
    dma_kill_ack,
    auto_kill_ack,
    ksw_kill_ack,
    sksc_kill_ack,
    bconv_kill_ack,
    mmul_kill_ack,
    ntt_kill_ack
  };
  wire [6:0] acks_now = acks | acks_in;
  wire bconv_issue = bconv_uop_valid && bconv_uop_ready;
  wire sksc_issue = sksc_uop_valid && sksc_uop_ready;
  wire ksw_issue = ksw_uop_valid && ksw_uop_ready;
  wire auto_issue = auto_uop_valid && auto_uop_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      draining    <= 2'b00;
      acks        <= 7'd0;
      passed      <= 2'b00;
      header_seen <= 2'b00;
    end else begin
      if (kill_valid) begin
        draining[kill_job] <= 1'b1;
        acks               <= acks_in;
      end else if (draining != 2'b00) begin
        acks <= acks_now;
        if (&acks_now) draining <= 2'b00;
      end
      if (chk_start_valid) begin
        passed[chk_start_job]      <= 1'b0;
        header_seen[chk_start_job] <= 1'b0;
      end
      if (chk_pass_valid) passed[chk_pass_job] <= 1'b1;
      if (dctl_issue && dctl_header) header_seen[dctl_job] <= 1'b1;
    end
  end

  // Kills do not overlap, so one set of acknowledge bits is enough
  a_kill_single :
  assert property (kill_valid |-> draining == 2'b00);

  // Nothing of a killed job is issued until every unit has acknowledged
  a_no_din_after_kill :
  assert property (din_issue |-> !draining[din_uop[`BXM_DIN_JOB]]);
  a_no_mmul_after_kill :
  assert property (mmul_issue |-> !draining[mmul_uop[`BXM_UOP_JOB]]);
  a_no_ntt_after_kill :
  assert property (ntt_issue |-> !draining[ntt_uop[`BXM_UOP_JOB]]);
  a_no_bconv_after_kill :
  assert property (bconv_issue |-> !draining[bconv_uop[`BXM_UOP_JOB]]);
  a_no_sksc_after_kill :
  assert property (sksc_issue |-> !draining[sksc_uop[`BXM_UOP_JOB]]);
  a_no_ksw_after_kill :
  assert property (ksw_issue |-> !draining[ksw_uop[`BXM_UOP_JOB]]);
  a_no_auto_after_kill :
  assert property (auto_issue |-> !draining[auto_uop[`BXM_UOP_JOB]]);
  a_no_dout_after_kill :
  assert property (dout_issue |-> !draining[dout_job]);
  a_no_dctl_after_kill :
  assert property (dctl_issue && !dctl_free |-> !draining[dctl_job]);
  a_no_issue_in_kill :
  assert property (kill_valid |-> !(din_issue && din_uop[`BXM_DIN_JOB] == kill_job) &&
                   !(mmul_issue && mmul_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(ntt_issue && ntt_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(bconv_issue && bconv_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(sksc_issue && sksc_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(ksw_issue && ksw_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(auto_issue && auto_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(dout_issue && dout_job == kill_job) &&
                   !(dctl_issue && !dctl_free && dctl_job == kill_job));

  // ==========================================================================
  // Write-back order
  // ==========================================================================
  a_dout_body_only :
  assert property (dout_valid |-> dout_body);
  a_dctl_inline_only :
  assert property (dctl_valid |-> dctl_header || dctl_cpl);
  a_header_after_pass :
  assert property (dctl_issue && dctl_header |-> passed[dctl_job]);
  a_first_header_zero :
  assert property (dctl_issue && dctl_header && !header_seen[dctl_job] |-> dctl_data == 512'd0);
  a_body_after_pass :
  assert property (dout_issue && dout_body |-> passed[dout_job] && header_seen[dout_job]);
  a_inline_class :
  assert property (dctl_valid && dctl_cpl |-> dctl_head_cls == `BXM_WCLS_CPL);
  // A write without a job is a completion of a rejected command
  a_free_is_cpl :
  assert property (dctl_valid && dctl_free |-> dctl_cpl && !dctl_job);

  // ==========================================================================
  // Front end
  // ==========================================================================
  // A fetch starts only when no earlier command waits for its verdict
  a_fetch_front_empty :
  assert property (f_req_valid |-> front_idle);

  // ==========================================================================
  // Software reset
  // ==========================================================================
  a_quiet_idle :
  assert property (srst_quiet |-> dma_idle && draining == 2'b00);
  a_quiet_pulse :
  assert property (srst_quiet |=> !srst_quiet);

  c_ctl_past_body :
  cover property (dctl_valid && dout_valid && dctl_job != dout_job);

endmodule

bind bxm_cmd bxm_cmd_sva u_sva (.*);

// ============================================================================
// Program generator set versions
// ============================================================================
module bxm_cmd_prog_sva #(
    parameter LLPS = 128
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       emit,
    input logic [     `BXM_TGT_W-1:0] target_reg,
    input logic [           LLPS-1:0] s0_mask,
    input logic [           LLPS-1:0] s1_mask,
    input logic [           LLPS-1:0] d_mask,
    input logic [ `BXM_CMD_LLP_W-1:0] s0_lp_reg,
    input logic [ `BXM_CMD_LLP_W-1:0] s1_lp_reg,
    input logic [ `BXM_CMD_LLP_W-1:0] d_lp_reg,
    input logic [`BXM_CMD_SETN_W-1:0] s0_n_reg,
    input logic [`BXM_CMD_SETS_W-1:0] s0_st_reg,
    input logic [`BXM_CMD_SETN_W-1:0] s1_n_reg,
    input logic [`BXM_CMD_SETS_W-1:0] s1_st_reg,
    input logic [`BXM_CMD_SETN_W-1:0] d_n_reg,
    input logic [`BXM_CMD_SETS_W-1:0] d_st_reg,
    input logic [ `BXM_CMD_CNT_W-1:0] ew_reg    [LLPS],
    input logic [ `BXM_CMD_CNT_W-1:0] er_reg    [LLPS],
    input logic [     `BXM_SBT_W-1:0] step_sbt
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  logic mixed;

  always_comb begin
    mixed = 1'b0;
    for (int e = 0; e < LLPS; e++) begin
      if (s0_mask[e] && ew_reg[e] != ew_reg[s0_lp_reg]) mixed = 1'b1;
      if (s1_mask[e] && ew_reg[e] != ew_reg[s1_lp_reg]) mixed = 1'b1;
      if (d_mask[e] && (ew_reg[e] != ew_reg[d_lp_reg] || er_reg[e] != er_reg[d_lp_reg]))
        mixed = 1'b1;
    end
  end

  // Every member of a set has the version the tag records for its first LP
  a_set_versions :
  assert property (emit |-> !mixed);

  // A stride other than one covers at most four members
  a_set_stride :
  assert property (emit |-> (s0_st_reg == 5'd1 || s0_n_reg <= 4'd4) && (s1_st_reg == 5'd1 || s1_n_reg <= 4'd4) &&
                   (d_st_reg == 5'd1 || d_n_reg <= 4'd4));

  // Sets never wrap past the last local LP
  a_set_bounds :
  assert property (emit |-> int'(s0_lp_reg) + int'(s0_n_reg) * int'(s0_st_reg) <= LLPS + int'(s0_st_reg) &&
                   (s1_mask == '0 || int'(s1_lp_reg) + int'(s1_n_reg) * int'(s1_st_reg) <= LLPS + int'(s1_st_reg)) &&
                   int'(d_lp_reg) + int'(d_n_reg) * int'(d_st_reg) <= LLPS + int'(d_st_reg));

  // bxm_cmd_ingest tags every body read with zero counts, which is right only
  // while the read is the first access to its one LP
  a_din_first :
  assert property (emit && target_reg == `BXM_TGT_DIN |-> step_sbt[`BXM_SBT_DR] == '0 &&
                   step_sbt[`BXM_SBT_DW] == '0 && d_n_reg == 4'd1 && !step_sbt[`BXM_SBT_S0V] &&
                   !step_sbt[`BXM_SBT_S1V] && !step_sbt[`BXM_SBT_S2V]);

  c_tensor :
  cover property (emit && target_reg == `BXM_TGT_MMUL && d_n_reg == 4'd3);
  c_key_stream :
  cover property (emit && target_reg == `BXM_TGT_KSW && s0_n_reg > 4'd1);

endmodule

bind bxm_cmd_prog bxm_cmd_prog_sva #(.LLPS(LLPS)) u_prog_sva (.*);

// ============================================================================
// Result range against the key range
// ============================================================================
module bxm_cmd_job_sva (
    input logic                        clk,
    input logic                        rst,
    input logic                        uses_key_reg,
    input logic [   4*`BXM_ADDR_W-1:0] start_reg,
    input logic [                 3:0] limbs_reg,
    input logic [`BXM_LOGN_CODE_W-1:0] logn_reg,
    input logic                        claim_req,
    input logic                        claim_gnt,
    input logic                        kill_req,
    input logic [   `BXM_STATUS_W-1:0] status_reg,
    input logic [                 3:0] state_reg,
    input logic                        idle_reg,
    input logic                        active_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  localparam int AW = `BXM_ADDR_W;

  longint n;
  longint key_start;
  longint res_start;
  longint key_end;
  longint res_end;
  logic   key_hit;

  always_comb begin
    n         = longint'(4096) << logn_reg;
    key_start = longint'(start_reg[2*AW+:AW]);
    res_start = longint'(start_reg[3*AW+:AW]);
    key_end   = key_start + 64 + longint'(limbs_reg + 1) * longint'(limbs_reg) * 16 * n;
    res_end   = res_start + 64 + longint'(limbs_reg) * 16 * n;
    key_hit   = uses_key_reg && key_start < res_end && res_start < key_end;
  end

  // No job with its result over its key gets past the header stage
  assert property (claim_req && claim_gnt |-> !key_hit);

  // The idle flags follow the state register
  assert property ((idle_reg == (state_reg == 4'd0)) && (active_reg == !idle_reg));

  cover property (kill_req && key_hit && status_reg == `BXM_ST_MALFORMED);

endmodule

bind bxm_cmd_job bxm_cmd_job_sva u_job_sva (.*);

// ============================================================================
// Verdict at fetch
// ============================================================================
module bxm_cmd_check_sva (
    input logic                   clk,
    input logic                   rst,
    input logic                   stop,
    input logic                   in_valid,
    input logic [`BXM_SLOT_W-1:0] in_slot,
    input logic [`BXM_NSLOTS-1:0] slot_loaded,
    input logic                   reject_valid,
    input logic                   reject_ready,
    input logic [            7:0] reject_status,
    input logic                   pass_valid,
    input logic                   pass_ready,
    input logic                   hold_valid,
    input logic                   c_req_valid,
    input logic                   c_req_ready,
    input logic                   c_rsp_valid,
    input logic [`BXM_NSLOTS-1:0] slot_block,
    input logic [            2:0] state_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Cycles of the check's own, leaving out the waits for the constant port
  // and for a load of the command's slot
  localparam logic [2:0] ST_SLOT = 3'd1, ST_CRSP = 3'd3;

  logic [7:0] own;
  wire waiting = (c_req_valid && !c_req_ready) || (state_reg == ST_CRSP && !c_rsp_valid) ||
      (state_reg == ST_SLOT && slot_block[in_slot]);
  wire has_verdict = reject_valid || pass_valid;

  always_ff @(posedge clk) begin
    if (rst || stop || !in_valid || has_verdict) own <= 8'd0;
    else if (!waiting) own <= own + 8'd1;
  end

  // The verdict comes at most five cycles of its own after the command
  a_verdict_bound :
  assert property (in_valid && !has_verdict |-> own <= 8'd4);

  a_verdict_one :
  assert property (!(reject_valid && pass_valid));

  // The next command is fetched only once the check is empty, so verdicts
  // are at least six cycles apart
  int since;

  always_ff @(posedge clk) begin
    if (rst) since <= 15;
    else if ((reject_valid && reject_ready) || (pass_valid && pass_ready)) since <= 1;
    else if (since < 15) since <= since + 1;
  end

  a_verdict_gap :
  assert property (has_verdict |-> since >= 6);
  a_verdict_hold :
  assert property (reject_valid && !reject_ready |=> reject_valid && $stable(reject_status));
  a_verdict_held_command :
  assert property (reject_valid || pass_valid |-> in_valid);
  // A command holding its slot keeps it loaded, since a load waits for users
  a_pass_loaded :
  assert property (pass_valid |-> slot_loaded[in_slot]);
  a_hold_loaded :
  assert property (hold_valid |-> slot_loaded[in_slot]);

  c_reject_galois :
  cover property (reject_valid && reject_status == `BXM_ST_GALOIS);
  c_reject_limbs :
  cover property (reject_valid && reject_status == `BXM_ST_LIMBS);

endmodule

bind bxm_cmd_check bxm_cmd_check_sva u_check_sva (.*);

// ============================================================================
// Rejected completions
// ============================================================================
module bxm_cmd_reject_sva #(
    parameter DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   ctl_issued,
    input logic                   ctl_done,
    input logic [$clog2(DEPTH):0] wr_ptr_reg,
    input logic [$clog2(DEPTH):0] sent_ptr_reg,
    input logic [$clog2(DEPTH):0] issue_ptr_reg,
    input logic [$clog2(DEPTH):0] rd_ptr_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  localparam int PW = $clog2(DEPTH);

  logic [PW:0] held;
  logic [PW:0] sent;
  logic [PW:0] issued;

  always_comb begin
    held   = wr_ptr_reg - rd_ptr_reg;
    sent   = sent_ptr_reg - rd_ptr_reg;
    issued = issue_ptr_reg - rd_ptr_reg;
  end

  // Written, pushed, issued and answered entries stay in that order
  a_reject_order :
  assert property (issued <= sent && sent <= held && held <= DEPTH);
  a_reject_issue_pushed :
  assert property (ctl_issued |-> issue_ptr_reg != sent_ptr_reg);
  a_reject_done_issued :
  assert property (ctl_done |-> rd_ptr_reg != issue_ptr_reg);

endmodule

bind bxm_cmd_reject bxm_cmd_reject_sva #(.DEPTH(DEPTH)) u_reject_sva (.*);

// ============================================================================
// Ring entries, doorbell to completion write
// ============================================================================
module bxm_cmd_ring_sva (
    input logic                                   clk,
    input logic                                   rst,
    input logic [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_base,
    input logic [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2,
    input logic [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_tail,
    input logic [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_cq_base,
    input logic [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_head,
    input logic                                   fetch_valid,
    input logic                                   fetch_ready,
    input logic [              8*`BXM_WORD_W-1:0] fetch_cmd,
    input logic [            `BXM_CMD_RING_W-1:0] fetch_ring,
    input logic [                `BXM_ADDR_W-1:0] fetch_cq_addr,
    input logic                                   fetch_err,
    input logic                                   reject_valid,
    input logic                                   reject_ready,
    input logic [            `BXM_CMD_RING_W-1:0] dec_ring,
    input logic [                `BXM_ADDR_W-1:0] dec_cq_addr,
    input logic                                   dctl_valid,
    input logic                                   dctl_ready,
    input logic [                `BXM_DOUT_W-1:0] dctl_uop,
    input logic [                          511:0] dctl_data,
    input logic [                            1:0] dctl_head_cls,
    input logic                                   dctl_head_free,
    input logic [                            1:0] assign_valid,
    input logic [                            1:0] job_idle
);

  localparam int RINGS = `BXM_RINGS;
  localparam int AW = `BXM_ADDR_W;
  localparam int IW = `BXM_RING_IDX_W;
  localparam int LW = `BXM_RING_LOG2_W;
  localparam int ENTRIES = 1 << (IW - 1);
  // Command check to completion offer, within the bound of the interface
  // specification for a rejected command
  localparam int REJECT_BOUND = 20000;

  typedef enum logic [1:0] {
    FREE,
    POSTED,
    FETCHED
  } entry_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  entry_t          state    [RINGS] [ENTRIES];
  logic            phase    [RINGS] [ENTRIES];
  logic            rejected [RINGS] [ENTRIES];
  logic   [  15:0] tag      [RINGS] [ENTRIES];
  logic   [  63:0] stamp    [RINGS] [ENTRIES];
  logic   [IW-1:0] last_tail[RINGS];
  logic   [LW-1:0] last_size[RINGS];
  logic            pass     [RINGS];
  logic            lost     [RINGS];
  logic   [  63:0] cycle;

  function automatic int entry_of(int ring, logic [AW-1:0] addr);
    logic [AW-1:0] offset;
    offset = addr - ring_cq_base[ring*AW+:AW];
    return int'(offset[IW+3:4] & ~({IW{1'b1}} << ring_size_log2[ring*LW+:LW]));
  endfunction

  // Completion entry named by a write address, -1 when no queue or more
  // than one holds it
  function automatic int cpl_ring_of(logic [AW-1:0] addr);
    int found;
    logic [AW:0] size_bytes;
    found = -1;
    for (int r = 0; r < RINGS; r++) begin
      size_bytes = (AW + 1)'(16) << ring_size_log2[r*LW+:LW];
      if (addr >= ring_cq_base[r*AW+:AW] &&
          {1'b0, addr} < {1'b0, ring_cq_base[r*AW+:AW]} + size_bytes) begin
        found = (found == -1) ? r : -2;
      end
    end
    return (found < 0) ? -1 : found;
  endfunction

  wire          fetch_take = fetch_valid && fetch_ready;
  wire          reject_take = reject_valid && reject_ready;
  wire          cpl_issue = dctl_valid && dctl_ready && (dctl_head_cls == `BXM_WCLS_CPL);
  wire [AW-1:0] cpl_addr = dctl_uop[`BXM_DOUT_ADDR];
  int           cpl_ring;
  int           cpl_entry;
  int           fetch_entry;

  always_comb begin
    cpl_ring    = cpl_ring_of(cpl_addr);
    cpl_entry   = (cpl_ring < 0) ? 0 : entry_of(cpl_ring, cpl_addr);
    fetch_entry = entry_of(int'(fetch_ring), fetch_cq_addr);
  end

  // Entries from the old TAIL up to the new one are posted by the doorbell.
  // HEAD is 0 after a reset, so a TAIL held through it posts its entries. A
  // TAIL written backwards is outside the host rules, and its ring is not
  // followed again until the next reset.
  //
  // A posting flips the phase of its entry. A resize of an idle ring keeps
  // the phase of the pass in progress (pass), so the entries from HEAD up are
  // set to post in that pass and those below HEAD in the next one. A resize
  // of a ring that is not idle leaves it unfollowed until the next reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      for (int r = 0; r < RINGS; r++) begin
        last_tail[r] <= '0;
        last_size[r] <= ring_size_log2[r*LW+:LW];
        pass[r]      <= 1'b1;
        lost[r]      <= 1'b0;
        for (int k = 0; k < ENTRIES; k++) begin
          state[r][k] <= FREE;
          phase[r][k] <= 1'b0;
        end
      end
    end else begin
      cycle <= cycle + 1;
      for (int r = 0; r < RINGS; r++) begin
        logic [IW-1:0] mask;
        mask = ~({IW{1'b1}} << ring_size_log2[r*LW+:LW]);
        last_tail[r] <= ring_tail[r*IW+:IW];
        if (((ring_tail[r*IW+:IW] - ring_head[r*IW+:IW]) & mask) <
            ((last_tail[r] - ring_head[r*IW+:IW]) & mask)) begin
          lost[r] <= 1'b1;
        end else begin
          for (
              logic [IW-1:0] k = last_tail[r] & mask;
              k != (ring_tail[r*IW+:IW] & mask);
              k = (k + 1'b1) & mask
          ) begin
            state[r][k] <= POSTED;
            phase[r][k] <= !phase[r][k];
          end
        end
      end
      if (fetch_take) begin
        state[fetch_ring][fetch_entry]    <= FETCHED;
        tag[fetch_ring][fetch_entry]      <= fetch_err ? 16'd0 : fetch_cmd[31:16];
        rejected[fetch_ring][fetch_entry] <= 1'b0;
        stamp[fetch_ring][fetch_entry]    <= cycle;
      end
      if (reject_take) begin
        rejected[dec_ring][entry_of(int'(dec_ring), dec_cq_addr)] <= 1'b1;
      end
      if (cpl_issue && cpl_ring >= 0) begin
        state[cpl_ring][cpl_entry] <= FREE;
      end
      if (fetch_take && (fetch_entry == ((1 << ring_size_log2[fetch_ring*LW+:LW]) - 1))) begin
        pass[fetch_ring] <= !pass[fetch_ring];
      end

      for (int r = 0; r < RINGS; r++) begin
        int new_size;
        int head_new;
        bit idle;
        last_size[r] <= ring_size_log2[r*LW+:LW];
        if (ring_size_log2[r*LW+:LW] != last_size[r]) begin
          new_size = 1 << ring_size_log2[r*LW+:LW];
          head_new = int'(ring_head[r*IW+:IW]) % new_size;
          idle = 1'b1;
          for (int k = 0; k < ENTRIES; k++) if (state[r][k] != FREE) idle = 1'b0;
          if (!idle) begin
            lost[r] <= 1'b1;
          end else begin
            for (int k = 0; k < new_size; k++) phase[r][k] <= (k >= head_new) ? !pass[r] : pass[r];
          end
        end
      end
    end
  end

  // HEAD below the ring size, one cycle after a resize
  logic head_in_size;

  always_comb begin
    head_in_size = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      if ((ring_head[r*IW+:IW] & ({IW{1'b1}} << ring_size_log2[r*LW+:LW])) != '0)
        head_in_size = 1'b0;
    end
  end

  a_ring_head_in_size :
  assert property ($stable(ring_size_log2) |-> head_in_size);

  // HEAD never passes a command that is posted and not yet fetched
  logic head_posted;

  always_comb begin
    head_posted = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      logic [IW-1:0] mask;
      mask = ~({IW{1'b1}} << ring_size_log2[r*LW+:LW]);
      // An entry posted by a doorbell in this cycle is marked at its end
      if (!lost[r] && ((ring_head[r*IW+:IW] ^ ring_tail[r*IW+:IW]) & mask) != '0 &&
          state[r][ring_head[r*IW+:IW] & mask] != POSTED &&
          ((ring_head[r*IW+:IW] - last_tail[r]) & mask) >= ((ring_tail[r*IW+:IW] - last_tail[r]) & mask)) begin
        head_posted = 1'b0;
      end
    end
  end

  wire    cpl_known = cpl_issue && (cpl_ring >= 0) && !lost[cpl_ring];
  wire    fetch_known = fetch_take && !lost[fetch_ring];
  entry_t cpl_state;
  assign cpl_state = cpl_known ? state[cpl_ring][cpl_entry] : FREE;
  wire        cpl_phase = cpl_known ? phase[cpl_ring][cpl_entry] : 1'b0;
  wire [15:0] cpl_tag = cpl_known ? tag[cpl_ring][cpl_entry] : 16'd0;
  wire        cpl_rejected = cpl_known && rejected[cpl_ring][cpl_entry];
  wire [63:0] cpl_age = cpl_known ? cycle - stamp[cpl_ring][cpl_entry] : 0;

  // Each posted command is fetched once and gets one completion, at its own
  // index, with the phase of its pass and its own tag
  a_ring_fetch_posted :
  assert property (fetch_known |-> state[fetch_ring][fetch_entry] == POSTED);
  a_ring_head_posted :
  assert property (head_posted);
  a_ring_cpl_once :
  assert property (cpl_known |-> cpl_state == FETCHED);
  a_ring_cpl_phase :
  assert property (cpl_known |-> dctl_data[24] == cpl_phase);
  a_ring_cpl_tag :
  assert property (cpl_known |-> dctl_data[15:0] == cpl_tag);
  a_ring_cpl_noise :
  assert property (cpl_known && dctl_head_free |-> dctl_data[47:32] == 16'd0);
  a_ring_reject_bound :
  assert property (cpl_rejected |-> cpl_age <= REJECT_BOUND);
  a_ring_assign_idle :
  assert property ((assign_valid & ~job_idle) == 2'b00);

  c_ring_reject_cpl :
  cover property (cpl_known && dctl_head_free);
  c_ring_job_cpl :
  cover property (cpl_known && !dctl_head_free);
  c_ring_second_pass :
  cover property (cpl_known && !cpl_phase);

  wire unused_ring = ^ring_base;

endmodule

bind bxm_cmd bxm_cmd_ring_sva u_ring_sva (.*);
