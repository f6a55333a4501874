// ============================================================================
// bxm_cmd_prog.v : micro-op program generator
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_ksw_defs.vh"
`include "bxm_auto_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_prog #(
    parameter LLPS = 128
) (
    input  wire                          clk,
    input  wire                          rst,
    // Jobs, eligible requests only
    input  wire [                   1:0] req,
    output wire [                   1:0] done,
    input  wire [       2*`BXM_OP_W-1:0] job_op,
    input  wire [     2*`BXM_SLOT_W-1:0] job_slot,
    input  wire [                   7:0] job_limbs,
    input  wire [                   7:0] job_bsk,
    input  wire [                  63:0] job_galois,
    input  wire [2*`BXM_LOGN_CODE_W-1:0] job_logn,
    input  wire [       2*`BXM_LP_W-1:0] job_lp_base,
    input  wire [     2*`BXM_ADDR_W-1:0] job_addr_key,
    input  wire                          kill_valid,
    input  wire                          kill_job,
    // Queue pushes
    output wire                          push_valid,
    output wire [        `BXM_TGT_W-1:0] push_target,
    input  wire [                   5:0] push_ready,
    output wire                          push_job,
    output wire [        `BXM_UOP_W-1:0] push_data,
    output wire [        `BXM_SBT_W-1:0] push_sbt,
    output wire                          comp_push
);

  localparam [1:0] ST_IDLE = 2'd0, ST_CLEAR = 2'd1, ST_RUN = 2'd2;
  localparam LW = `BXM_CMD_LLP_W;
  localparam CW = `BXM_CMD_CNT_W;
  localparam LB = $clog2(LLPS);
  localparam integer LLPS_I = LLPS;
  localparam [LW:0] LLPS_V = LLPS_I[LW:0];

  reg [1:0] state_reg;
  reg job_reg;
  reg [3:0] phase_reg;
  reg [4:0] i_reg;
  reg [4:0] j_reg;
  reg [LW:0] clear_reg;

  // Expansion counts of the job being expanded
  reg [CW-1:0] ew_reg[0:LLPS-1];
  reg [CW-1:0] er_reg[0:LLPS-1];

  wire [`BXM_OP_W-1:0] op = job_op[job_reg*`BXM_OP_W+:`BXM_OP_W];
  wire [`BXM_SLOT_W-1:0] slot = job_slot[job_reg*`BXM_SLOT_W+:`BXM_SLOT_W];
  wire [3:0] limbs = job_limbs[job_reg*4+:4];
  wire [3:0] bsk = job_bsk[job_reg*4+:4];
  wire [14:0] galois = job_galois[job_reg*32+:15];
  wire [`BXM_LOGN_CODE_W-1:0] logn = job_logn[job_reg*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W];
  wire [`BXM_LP_W-1:0] lp_base = job_lp_base[job_reg*`BXM_LP_W+:`BXM_LP_W];
  wire [`BXM_ADDR_W-7:0] key_field = job_addr_key[job_reg*`BXM_ADDR_W+6+:`BXM_ADDR_W-6];

  // ==========================================================================
  // Plan of the next step, registered into the step being pushed
  // ==========================================================================
  wire [4:0] i_last;
  wire [4:0] j_last;
  wire phase_last;
  wire [`BXM_TGT_W-1:0] plan_target;
  wire [3:0] plan_unit_op;
  wire [`BXM_MI_W-1:0] plan_mi;
  wire [3:0] plan_idx;
  wire [8:0] plan_count;
  wire [1:0] plan_aux_sel;
  wire plan_s0_v;
  wire [LW-1:0] plan_s0_lp;
  wire [`BXM_CMD_SETN_W-1:0] plan_s0_n;
  wire [`BXM_CMD_SETS_W-1:0] plan_s0_st;
  wire plan_s1_v;
  wire [LW-1:0] plan_s1_lp;
  wire [`BXM_CMD_SETN_W-1:0] plan_s1_n;
  wire [`BXM_CMD_SETS_W-1:0] plan_s1_st;
  wire plan_s2_v;
  wire [LW-1:0] plan_s2_lp;
  wire plan_d_v;
  wire [LW-1:0] plan_d_lp;
  wire [`BXM_CMD_SETN_W-1:0] plan_d_n;
  wire [`BXM_CMD_SETS_W-1:0] plan_d_st;

  reg [`BXM_TGT_W-1:0] target_reg;
  reg [3:0] unit_op_reg;
  reg [`BXM_MI_W-1:0] mi_reg;
  reg [3:0] idx_reg;
  reg [8:0] count_reg;
  reg [1:0] aux_sel_reg;
  reg s0_v_reg;
  reg [LW-1:0] s0_lp_reg;
  reg [`BXM_CMD_SETN_W-1:0] s0_n_reg;
  reg [`BXM_CMD_SETS_W-1:0] s0_st_reg;
  reg s1_v_reg;
  reg [LW-1:0] s1_lp_reg;
  reg [`BXM_CMD_SETN_W-1:0] s1_n_reg;
  reg [`BXM_CMD_SETS_W-1:0] s1_st_reg;
  reg s2_v_reg;
  reg [LW-1:0] s2_lp_reg;
  reg d_v_reg;
  reg [LW-1:0] d_lp_reg;
  reg [`BXM_CMD_SETN_W-1:0] d_n_reg;
  reg [`BXM_CMD_SETS_W-1:0] d_st_reg;
  reg step_valid_reg;
  reg end_reg;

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
      .unit_op   (plan_unit_op),
      .mi        (plan_mi),
      .idx       (plan_idx),
      .count     (plan_count),
      .aux_sel   (plan_aux_sel),
      .din_b     (),
      .din_pt    (),
      .din_k     (),
      .s0_v      (plan_s0_v),
      .s0_lp     (plan_s0_lp),
      .s0_n      (plan_s0_n),
      .s0_st     (plan_s0_st),
      .s1_v      (plan_s1_v),
      .s1_lp     (plan_s1_lp),
      .s1_n      (plan_s1_n),
      .s1_st     (plan_s1_st),
      .s2_v      (plan_s2_v),
      .s2_lp     (plan_s2_lp),
      .d_v       (plan_d_v),
      .d_lp      (plan_d_lp),
      .d_n       (plan_d_n),
      .d_st      (plan_d_st)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Payload and scoreboard tag
  // ==========================================================================
  wire [ `BXM_LP_W-1:0] phys_s0 = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, s0_lp_reg};
  wire [ `BXM_LP_W-1:0] phys_s1 = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, s1_lp_reg};
  wire [ `BXM_LP_W-1:0] phys_s2 = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, s2_lp_reg};
  wire [ `BXM_LP_W-1:0] phys_dst = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, d_lp_reg};

  reg  [          31:0] aux;
  reg  [           4:0] flags;
  reg  [`BXM_UOP_W-1:0] step_data;
  reg  [`BXM_SBT_W-1:0] step_sbt;

  always @(*) begin
    aux   = 32'd0;
    flags = 5'd0;
    case (aux_sel_reg)
      `BXM_AUX_GALOIS: aux[`BXM_AUTO_AUX_G] = galois;
      `BXM_AUX_KEY: begin
        aux[`BXM_KSW_KEY_LO]   = key_field[31:0];
        flags[`BXM_KSW_KEY_HI] = key_field[33:32];
      end
      `BXM_AUX_PLP: aux[`BXM_KSW_AUX_PLP] = phys_s2;
      default: ;
    endcase
  end

  always @(*) begin
    step_data                 = {`BXM_UOP_W{1'b0}};
    step_data[`BXM_UOP_JOB]   = job_reg;
    step_data[`BXM_UOP_OP]    = unit_op_reg;
    step_data[`BXM_UOP_SRC0]  = phys_s0;
    step_data[`BXM_UOP_SRC1]  = s1_v_reg ? phys_s1 : {`BXM_LP_W{1'b0}};
    step_data[`BXM_UOP_DST]   = phys_dst;
    step_data[`BXM_UOP_MI]    = mi_reg;
    step_data[`BXM_UOP_LOGN]  = logn;
    step_data[`BXM_UOP_SLOT]  = slot;
    step_data[`BXM_UOP_LIMBS] = limbs;
    step_data[`BXM_UOP_IDX]   = idx_reg;
    step_data[`BXM_UOP_COUNT] = count_reg;
    step_data[`BXM_UOP_AUX]   = aux;
    step_data[`BXM_UOP_FLAGS] = flags;

    // Every member of a set shares the version of its first LP
    step_sbt                  = {`BXM_SBT_W{1'b0}};
    step_sbt[`BXM_SBT_S0V]    = s0_v_reg;
    step_sbt[`BXM_SBT_S0LP]   = s0_lp_reg;
    step_sbt[`BXM_SBT_S0N]    = s0_n_reg;
    step_sbt[`BXM_SBT_S0ST]   = s0_st_reg;
    step_sbt[`BXM_SBT_S0W]    = ew_reg[s0_lp_reg[LB-1:0]];
    step_sbt[`BXM_SBT_S1V]    = s1_v_reg;
    step_sbt[`BXM_SBT_S1LP]   = s1_lp_reg;
    step_sbt[`BXM_SBT_S1N]    = s1_n_reg;
    step_sbt[`BXM_SBT_S1ST]   = s1_st_reg;
    step_sbt[`BXM_SBT_S1W]    = ew_reg[s1_lp_reg[LB-1:0]];
    step_sbt[`BXM_SBT_S2V]    = s2_v_reg;
    step_sbt[`BXM_SBT_S2LP]   = s2_lp_reg;
    step_sbt[`BXM_SBT_S2W]    = ew_reg[s2_lp_reg[LB-1:0]];
    step_sbt[`BXM_SBT_DV]     = d_v_reg;
    step_sbt[`BXM_SBT_DLP]    = d_lp_reg;
    step_sbt[`BXM_SBT_DN]     = d_n_reg;
    step_sbt[`BXM_SBT_DST]    = d_st_reg;
    step_sbt[`BXM_SBT_DR]     = er_reg[d_lp_reg[LB-1:0]];
    step_sbt[`BXM_SBT_DW]     = ew_reg[d_lp_reg[LB-1:0]];
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // The plan of the next step is registered, and a step with nothing to push
  // is dropped there. Body reads are pushed by bxm_cmd_ingest, so they are
  // only counted here.
  //
  // A step that is pushed moves into the output registers, and the LP counts
  // take it in the same cycle. The program ends once the output registers
  // are empty, so every compute push is counted by its job before the done
  // pulse.
  reg                  out_valid_reg;
  reg [`BXM_TGT_W-1:0] out_target_reg;
  reg [`BXM_UOP_W-1:0] out_data_reg;
  reg [`BXM_SBT_W-1:0] out_sbt_reg;
  reg                  comp_push_reg;
  reg                  out_ready;

  always @(*) begin
    case (out_target_reg)
      `BXM_TGT_MMUL:  out_ready = push_ready[0];
      `BXM_TGT_NTT:   out_ready = push_ready[1];
      `BXM_TGT_BCONV: out_ready = push_ready[2];
      `BXM_TGT_SKSC:  out_ready = push_ready[3];
      `BXM_TGT_KSW:   out_ready = push_ready[4];
      `BXM_TGT_AUTO:  out_ready = push_ready[5];
      default:        out_ready = 1'b0;
    endcase
  end

  wire killed = kill_valid && (kill_job == job_reg);
  wire running = (state_reg == ST_RUN) && !killed;
  wire skip = (target_reg == `BXM_TGT_DIN);
  wire out_taken = out_valid_reg && out_ready;
  wire out_free = !out_valid_reg || out_taken;
  wire advance = running && step_valid_reg && (out_free || skip);
  wire emit = advance;
  wire load = running && !end_reg && (!step_valid_reg || advance);
  wire last_step = phase_last && (i_reg == i_last) && (j_reg == j_last);
  wire finish = running && end_reg && !step_valid_reg && !out_valid_reg;
  reg [1:0] done_reg;

  // A request stays up for a cycle after its done pulse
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
          if (offer != 2'b00) begin
            job_reg   <= !offer[0];
            clear_reg <= {(LW + 1) {1'b0}};
            state_reg <= ST_CLEAR;
          end
        end

        ST_CLEAR: begin
          clear_reg <= clear_reg + 1'b1;
          if (killed) begin
            state_reg <= ST_IDLE;
          end else if (clear_reg == LLPS_V - 1'b1) begin
            state_reg <= ST_RUN;
          end
          phase_reg <= 4'd0;
          i_reg     <= 5'd0;
          j_reg     <= 5'd0;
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
              step_valid_reg <= (plan_target != `BXM_TGT_NONE);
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

  // Output registers
  always @(posedge clk) begin
    if (rst || killed) begin
      out_valid_reg <= 1'b0;
    end else if (advance && !skip) begin
      out_valid_reg <= 1'b1;
    end else if (out_taken) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      comp_push_reg <= 1'b0;
    end else begin
      comp_push_reg <= out_taken && !killed;
    end
    if (advance && !skip) begin
      out_target_reg <= target_reg;
      out_data_reg   <= step_data;
      out_sbt_reg    <= step_sbt;
    end
  end

  // Step fields, no reset
  always @(posedge clk) begin
    if (load) begin
      target_reg  <= plan_target;
      unit_op_reg <= plan_unit_op;
      mi_reg      <= plan_mi;
      idx_reg     <= plan_idx;
      count_reg   <= plan_count;
      aux_sel_reg <= plan_aux_sel;
      s0_v_reg    <= plan_s0_v;
      s0_lp_reg   <= plan_s0_lp;
      s0_n_reg    <= plan_s0_n;
      s0_st_reg   <= plan_s0_st;
      s1_v_reg    <= plan_s1_v;
      s1_lp_reg   <= plan_s1_lp;
      s1_n_reg    <= plan_s1_n;
      s1_st_reg   <= plan_s1_st;
      s2_v_reg    <= plan_s2_v;
      s2_lp_reg   <= plan_s2_lp;
      d_v_reg     <= plan_d_v;
      d_lp_reg    <= plan_d_lp;
      d_n_reg     <= plan_d_n;
      d_st_reg    <= plan_d_st;
    end
  end

  // ==========================================================================
  // Expansion counts, cleared one entry per cycle before a program
  // ==========================================================================
  wire [LLPS-1:0] s0_mask;
  wire [LLPS-1:0] s1_mask;
  wire [LLPS-1:0] s2_mask;
  wire [LLPS-1:0] d_mask;

  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_s0_set (
      .valid (s0_v_reg),
      .first (s0_lp_reg),
      .count (s0_n_reg),
      .stride(s0_st_reg),
      .mask  (s0_mask)
  );
  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_s1_set (
      .valid (s1_v_reg),
      .first (s1_lp_reg),
      .count (s1_n_reg),
      .stride(s1_st_reg),
      .mask  (s1_mask)
  );
  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_s2_set (
      .valid (s2_v_reg),
      .first (s2_lp_reg),
      .count (4'd1),
      .stride(5'd1),
      .mask  (s2_mask)
  );
  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_d_set (
      .valid (d_v_reg),
      .first (d_lp_reg),
      .count (d_n_reg),
      .stride(d_st_reg),
      .mask  (d_mask)
  );

  integer e;

  always @(posedge clk) begin
    if (state_reg == ST_CLEAR) begin
      ew_reg[clear_reg[LB-1:0]] <= {CW{1'b0}};
      er_reg[clear_reg[LB-1:0]] <= {CW{1'b0}};
    end else if (emit) begin
      for (e = 0; e < LLPS; e = e + 1) begin
        ew_reg[e] <= ew_reg[e] + {{(CW - 1) {1'b0}}, d_mask[e]};
        er_reg[e] <= er_reg[e] + {{(CW - 1) {1'b0}}, s0_mask[e]} +
            {{(CW - 1) {1'b0}}, s1_mask[e]} + {{(CW - 1) {1'b0}}, s2_mask[e]};
      end
    end
  end

  assign done        = done_reg;
  assign push_job    = job_reg;
  assign push_valid  = out_valid_reg;
  assign push_target = out_target_reg;
  assign push_data   = out_data_reg;
  assign push_sbt    = out_sbt_reg;
  assign comp_push   = comp_push_reg;

endmodule
