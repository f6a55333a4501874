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
    input logic [          511:0] dout_data,
    input logic                   mmul_uop_valid,
    input logic                   mmul_uop_ready,
    input logic [ `BXM_UOP_W-1:0] mmul_uop,
    input logic                   ntt_uop_valid,
    input logic                   ntt_uop_ready,
    input logic [ `BXM_UOP_W-1:0] ntt_uop,
    input logic                   scrub_valid,
    input logic                   scrub_ready,
    input logic [  `BXM_LP_W-1:0] scrub_lp,
    input logic [  `BXM_LP_W-1:0] scrub_count,
    input logic                   kill_valid,
    input logic                   kill_job,
    input logic                   ntt_kill_ack,
    input logic                   mmul_kill_ack,
    input logic                   dma_kill_ack,
    input logic                   chk_start_valid,
    input logic                   chk_start_job,
    input logic                   chk_pass_valid,
    input logic                   chk_pass_job,
    input logic                   srst_quiet,
    input logic                   dma_idle,
    input logic                   cpl_valid,
    input logic [            1:0] dout_head_cls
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
  ) && $stable(
      dout_data
  ) || kill_valid && kill_job == $past(
      dout_uop[`BXM_DOUT_JOB]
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
  logic [2:0] acks;
  logic [1:0] passed;
  logic [1:0] header_seen;

  wire        din_issue = din_valid && din_ready;
  wire        dout_issue = dout_valid && dout_ready;
  wire        mmul_issue = mmul_uop_valid && mmul_uop_ready;
  wire        ntt_issue = ntt_uop_valid && ntt_uop_ready;
  wire        dout_job = dout_uop[`BXM_DOUT_JOB];
  wire        dout_header = dout_uop[`BXM_DOUT_KIND] == `BXM_DOUT_HEADER;
  wire        dout_cpl = dout_uop[`BXM_DOUT_KIND] == `BXM_DOUT_CPL;
  wire        dout_body = dout_uop[`BXM_DOUT_KIND] == `BXM_DOUT_BODYLP;
  wire  [2:0] acks_now = acks | {dma_kill_ack, mmul_kill_ack, ntt_kill_ack};

  always_ff @(posedge clk) begin
    if (rst) begin
      draining    <= 2'b00;
      acks        <= 3'b000;
      passed      <= 2'b00;
      header_seen <= 2'b00;
    end else begin
      if (kill_valid) begin
        draining[kill_job] <= 1'b1;
        acks               <= {dma_kill_ack, mmul_kill_ack, ntt_kill_ack};
      end else if (draining != 2'b00) begin
        acks <= acks_now;
        if (acks_now == 3'b111) draining <= 2'b00;
      end
      if (chk_start_valid) begin
        passed[chk_start_job]      <= 1'b0;
        header_seen[chk_start_job] <= 1'b0;
      end
      if (chk_pass_valid) passed[chk_pass_job] <= 1'b1;
      if (dout_issue && dout_header) header_seen[dout_job] <= 1'b1;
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
  a_no_dout_after_kill :
  assert property (dout_issue |-> !draining[dout_job]);
  a_no_issue_in_kill :
  assert property (kill_valid |-> !(din_issue && din_uop[`BXM_DIN_JOB] == kill_job) &&
                   !(mmul_issue && mmul_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(ntt_issue && ntt_uop[`BXM_UOP_JOB] == kill_job) &&
                   !(dout_issue && dout_job == kill_job));

  // ==========================================================================
  // Write-back order
  // ==========================================================================
  a_header_after_pass :
  assert property (dout_issue && dout_header |-> passed[dout_job]);
  a_first_header_zero :
  assert property (dout_issue && dout_header && !header_seen[dout_job] |-> dout_data == 512'd0);
  a_body_after_pass :
  assert property (dout_issue && dout_body |-> passed[dout_job] && header_seen[dout_job]);
  a_inline_class :
  assert property (dout_valid && dout_cpl |-> dout_head_cls == `BXM_WCLS_CPL);

  // ==========================================================================
  // Software reset
  // ==========================================================================
  a_quiet_idle :
  assert property (srst_quiet |-> dma_idle && draining == 2'b00);
  a_quiet_pulse :
  assert property (srst_quiet |=> !srst_quiet);

endmodule

bind bxm_cmd bxm_cmd_sva u_sva (.*);
