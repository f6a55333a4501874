// ============================================================================
// bxm_cmd_ingest.v : body reads of each program, ahead of its compute
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_ingest (
    input  wire                          clk,
    input  wire                          rst,
    // Jobs with a claimed region, in claim order
    input  wire [                   1:0] req,
    output wire [                   1:0] done,
    input  wire [       2*`BXM_OP_W-1:0] job_op,
    input  wire [                   7:0] job_limbs,
    input  wire [                   7:0] job_bsk,
    input  wire [2*`BXM_LOGN_CODE_W-1:0] job_logn,
    input  wire [       2*`BXM_LP_W-1:0] job_lp_base,
    input  wire [     2*`BXM_ADDR_W-1:0] job_addr_a,
    input  wire [     2*`BXM_ADDR_W-1:0] job_addr_b,
    input  wire                          kill_valid,
    input  wire                          kill_job,
    // DMA-in pushes
    output wire                          push_valid,
    input  wire                          push_ready,
    output wire                          push_job,
    output reg  [        `BXM_DIN_W-1:0] push_data,
    output reg  [        `BXM_SBT_W-1:0] push_sbt
);

  localparam [1:0] ST_IDLE = 2'd0, ST_RUN = 2'd1;
  localparam LW = `BXM_CMD_LLP_W;

  reg [1:0] state_reg;
  reg job_reg;
  reg [3:0] phase_reg;
  reg [4:0] i_reg;
  reg [4:0] j_reg;

  wire [`BXM_OP_W-1:0] op = job_op[job_reg*`BXM_OP_W+:`BXM_OP_W];
  wire [3:0] limbs = job_limbs[job_reg*4+:4];
  wire [3:0] bsk = job_bsk[job_reg*4+:4];
  wire [`BXM_LOGN_CODE_W-1:0] logn = job_logn[job_reg*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W];
  wire [`BXM_LP_W-1:0] lp_base = job_lp_base[job_reg*`BXM_LP_W+:`BXM_LP_W];
  wire [`BXM_ADDR_W-1:0] addr_a = job_addr_a[job_reg*`BXM_ADDR_W+:`BXM_ADDR_W];
  wire [`BXM_ADDR_W-1:0] addr_b = job_addr_b[job_reg*`BXM_ADDR_W+:`BXM_ADDR_W];

  // ==========================================================================
  // Plan of the next step, body reads only
  // ==========================================================================
  wire [4:0] i_last;
  wire [4:0] j_last;
  wire phase_last;
  wire [`BXM_TGT_W-1:0] plan_target;
  wire [`BXM_MI_W-1:0] plan_mi;
  wire plan_din_b;
  wire plan_din_pt;
  wire [4:0] plan_din_k;
  wire plan_d_v;
  wire [LW-1:0] plan_d_lp;
  wire [`BXM_CMD_SETN_W-1:0] plan_d_n;
  wire [`BXM_CMD_SETS_W-1:0] plan_d_st;

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_cmd_plan u_plan (
      .op        (op),
      .limbs     (limbs),
      .bsk       (bsk),
      .phase     (phase_reg),
      .i         (i_reg),
      .j         (j_reg),
      .i_last    (i_last),
      .j_last    (j_last),
      .phase_last(phase_last),
      .target    (plan_target),
      .unit_op   (),
      .mi        (plan_mi),
      .idx       (),
      .count     (),
      .aux_sel   (),
      .din_b     (plan_din_b),
      .din_pt    (plan_din_pt),
      .din_k     (plan_din_k),
      .s0_v      (),
      .s0_lp     (),
      .s0_n      (),
      .s0_st     (),
      .s1_v      (),
      .s1_lp     (),
      .s1_n      (),
      .s1_st     (),
      .s2_v      (),
      .s2_lp     (),
      .d_v       (plan_d_v),
      .d_lp      (plan_d_lp),
      .d_n       (plan_d_n),
      .d_st      (plan_d_st)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [`BXM_MI_W-1:0] mi_reg;
  reg din_b_reg;
  reg din_pt_reg;
  reg [4:0] din_k_reg;
  reg d_v_reg;
  reg [LW-1:0] d_lp_reg;
  reg [`BXM_CMD_SETN_W-1:0] d_n_reg;
  reg [`BXM_CMD_SETS_W-1:0] d_st_reg;
  reg step_valid_reg;
  reg end_reg;

  // ==========================================================================
  // Payload and scoreboard tag
  // ==========================================================================
  wire [4:0] limbs2 = {limbs, 1'b0};
  wire [4:0] lp_shift = {3'd0, logn} + 5'd15;
  wire [23:0] lp_bytes = 24'd1 << lp_shift;
  wire [`BXM_ADDR_W-1:0] offset = {{(`BXM_ADDR_W - 5) {1'b0}}, din_k_reg} << lp_shift;
  wire [31:0] after = {27'd0, limbs2 - 5'd1 - din_k_reg} << lp_shift;
  wire [`BXM_LP_W-1:0] phys_dst = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, d_lp_reg};

  always @(*) begin
    push_data = {`BXM_DIN_W{1'b0}};
    push_data[`BXM_DIN_JOB] = job_reg;
    push_data[`BXM_DIN_KIND] = `BXM_DIN_BODYLP;
    push_data[`BXM_DIN_BODY] = din_b_reg ? `BXM_BODY_B : `BXM_BODY_A;
    push_data[`BXM_DIN_MI] = mi_reg;
    push_data[`BXM_DIN_LP] = phys_dst;
    push_data[`BXM_DIN_LOGN] = logn;
    push_data[`BXM_DIN_ADDR]  = (din_b_reg ? addr_b : addr_a) + `BXM_HDR_BYTES +
        (din_pt_reg ? {`BXM_ADDR_W{1'b0}} : offset);
    push_data[`BXM_DIN_BYTES] = lp_bytes;
    push_data[`BXM_DIN_AFTER] = din_pt_reg ? 32'd0 : after;
    push_data[`BXM_DIN_FIRST] = din_pt_reg || (din_k_reg == 5'd0);

    // A body read is the first access to its LP in every program, so its
    // counts to reach are zero. The program generator asserts this.
    push_sbt = {`BXM_SBT_W{1'b0}};
    push_sbt[`BXM_SBT_DV] = d_v_reg;
    push_sbt[`BXM_SBT_DLP] = d_lp_reg;
    push_sbt[`BXM_SBT_DN] = d_n_reg;
    push_sbt[`BXM_SBT_DST] = d_st_reg;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // The walk stops when its job's request drops, because the job has then
  // failed and its kill may not have been sent yet.
  wire killed = (kill_valid && (kill_job == job_reg)) || !req[job_reg];
  wire running = (state_reg == ST_RUN) && !killed;
  wire advance = running && step_valid_reg && push_ready;
  wire load = running && !end_reg && (!step_valid_reg || advance);
  wire last_step = phase_last && (i_reg == i_last) && (j_reg == j_last);
  wire finish = running && end_reg && (!step_valid_reg || advance);
  reg [1:0] done_reg;

  wire [1:0] offer = req & ~done_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_IDLE;
      done_reg       <= 2'b00;
      step_valid_reg <= 1'b0;
      end_reg        <= 1'b0;
    end else begin
      done_reg <= 2'b00;
      case (state_reg)
        ST_IDLE: begin
          step_valid_reg <= 1'b0;
          end_reg        <= 1'b0;
          phase_reg      <= 4'd0;
          i_reg          <= 5'd0;
          j_reg          <= 5'd0;
          if (offer != 2'b00) begin
            job_reg   <= !offer[0];
            state_reg <= ST_RUN;
          end
        end

        default: begin
          if (killed) begin
            state_reg <= ST_IDLE;
          end else if (finish) begin
            done_reg[job_reg] <= 1'b1;
            state_reg         <= ST_IDLE;
          end else begin
            if (advance) begin
              step_valid_reg <= 1'b0;
            end
            if (load) begin
              step_valid_reg <= (plan_target == `BXM_TGT_DIN);
              end_reg        <= last_step;
              if (j_reg != j_last) begin
                j_reg <= j_reg + 5'd1;
              end else begin
                j_reg <= 5'd0;
                if (i_reg != i_last) begin
                  i_reg <= i_reg + 5'd1;
                end else begin
                  i_reg     <= 5'd0;
                  phase_reg <= phase_reg + 4'd1;
                end
              end
            end
          end
        end
      endcase
    end
  end

  // Step fields, no reset
  always @(posedge clk) begin
    if (load) begin
      mi_reg     <= plan_mi;
      din_b_reg  <= plan_din_b;
      din_pt_reg <= plan_din_pt;
      din_k_reg  <= plan_din_k;
      d_v_reg    <= plan_d_v;
      d_lp_reg   <= plan_d_lp;
      d_n_reg    <= plan_d_n;
      d_st_reg   <= plan_d_st;
    end
  end

  assign done       = done_reg;
  assign push_job   = job_reg;
  assign push_valid = running && step_valid_reg;

endmodule
