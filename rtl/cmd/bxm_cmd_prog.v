// ============================================================================
// bxm_cmd_prog.v : micro-op program generator
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_prog (
    input  wire                          clk,
    input  wire                          rst,
    // Jobs, eligible requests only
    input  wire [                   1:0] req,
    output wire [                   1:0] done,
    input  wire [       2*`BXM_OP_W-1:0] job_op,
    input  wire [     2*`BXM_SLOT_W-1:0] job_slot,
    input  wire [                   7:0] job_limbs,
    input  wire [2*`BXM_LOGN_CODE_W-1:0] job_logn,
    input  wire [       2*`BXM_LP_W-1:0] job_lp_base,
    input  wire [     2*`BXM_ADDR_W-1:0] job_addr_a,
    input  wire [     2*`BXM_ADDR_W-1:0] job_addr_b,
    input  wire                          kill_valid,
    input  wire                          kill_job,
    // Queue pushes
    output wire                          din_valid,
    input  wire                          din_ready,
    output wire                          mmul_valid,
    input  wire                          mmul_ready,
    output wire                          ntt_valid,
    input  wire                          ntt_ready,
    output wire                          push_job,
    output reg  [        `BXM_DIN_W-1:0] push_data,
    output reg  [        `BXM_SBT_W-1:0] push_sbt,
    output wire                          comp_push
);

  localparam [1:0] ST_IDLE = 2'd0, ST_CLEAR = 2'd1, ST_RUN = 2'd2;
  localparam [1:0] Q_NONE = 2'd0, Q_DIN = 2'd1, Q_MMUL = 2'd2, Q_NTT = 2'd3;
  localparam LW = `BXM_CMD_LLP_W;
  localparam CW = `BXM_CMD_CNT_W;
  localparam [LW:0] LLPS_V = `BXM_CMD_LLPS;

  reg [1:0] state_reg;
  reg job_reg;
  reg pre_reg;
  reg poly_reg;
  reg [3:0] limb_reg;
  reg [2:0] step_reg;
  reg [LW:0] clear_reg;

  // Expansion counts of the job being expanded
  reg [CW-1:0] ew_reg[0:`BXM_CMD_LLPS-1];
  reg [CW-1:0] er_reg[0:`BXM_CMD_LLPS-1];

  wire [`BXM_OP_W-1:0] op = job_op[job_reg*`BXM_OP_W+:`BXM_OP_W];
  wire [`BXM_SLOT_W-1:0] slot = job_slot[job_reg*`BXM_SLOT_W+:`BXM_SLOT_W];
  wire [3:0] limbs = job_limbs[job_reg*4+:4];
  wire [`BXM_LOGN_CODE_W-1:0] logn = job_logn[job_reg*`BXM_LOGN_CODE_W+:`BXM_LOGN_CODE_W];
  wire [`BXM_LP_W-1:0] lp_base = job_lp_base[job_reg*`BXM_LP_W+:`BXM_LP_W];
  wire [`BXM_ADDR_W-1:0] addr_a = job_addr_a[job_reg*`BXM_ADDR_W+:`BXM_ADDR_W];
  wire [`BXM_ADDR_W-1:0] addr_b = job_addr_b[job_reg*`BXM_ADDR_W+:`BXM_ADDR_W];

  wire add_like = (op == `BXM_OP_ADD) || (op == `BXM_OP_SUB);
  wire pt_mul = (op == `BXM_OP_PTMUL);
  wire [2:0] last_step = add_like ? 3'd2 : pt_mul ? 3'd4 : 3'd1;

  // ==========================================================================
  // Local LP map
  // ==========================================================================
  wire [4:0] limbs2 = {limbs, 1'b0};
  wire [4:0] k_index = (poly_reg ? {1'b0, limbs} : 5'd0) + {1'b0, limb_reg};
  wire [LW-1:0] lp_a = {{(LW - 5) {1'b0}}, k_index};
  wire [LW-1:0] lp_b = {{(LW - 5) {1'b0}}, limbs2 + k_index};
  wire [LW-1:0] lp_pt = {{(LW - 5) {1'b0}}, limbs2};
  wire [LW-1:0] lp_lift = {{(LW - 5) {1'b0}}, limbs2 + 5'd1 + {1'b0, limb_reg}};

  // ==========================================================================
  // Current micro-op
  // ==========================================================================
  reg [1:0] target;
  reg din_b;
  reg din_pt;
  reg [3:0] unit_op;
  reg has_s0;
  reg has_s1;
  reg [LW-1:0] s0;
  reg [LW-1:0] s1;
  reg [LW-1:0] dst;

  always @(*) begin
    target  = Q_NONE;
    din_b   = 1'b0;
    din_pt  = 1'b0;
    unit_op = `BXM_MMUL_ADD;
    has_s0  = 1'b0;
    has_s1  = 1'b0;
    s0      = lp_a;
    s1      = lp_b;
    dst     = lp_a;
    if (pre_reg) begin
      target = Q_DIN;
      din_pt = 1'b1;
      dst    = lp_pt;
    end else if (add_like) begin
      case (step_reg)
        3'd0: target = Q_DIN;
        3'd1: begin
          target = Q_DIN;
          din_b  = 1'b1;
          dst    = lp_b;
        end
        default: begin
          target  = Q_MMUL;
          unit_op = (op == `BXM_OP_SUB) ? `BXM_MMUL_SUB : `BXM_MMUL_ADD;
          has_s0  = 1'b1;
          has_s1  = 1'b1;
        end
      endcase
    end else if (pt_mul) begin
      case (step_reg)
        3'd0: begin
          target  = poly_reg ? Q_NONE : Q_NTT;
          unit_op = `BXM_NTT_FWD_LIFT;
          has_s0  = 1'b1;
          s0      = lp_pt;
          dst     = lp_lift;
        end
        3'd1: target = Q_DIN;
        3'd2: begin
          target  = Q_NTT;
          unit_op = `BXM_NTT_FWD;
          has_s0  = 1'b1;
        end
        3'd3: begin
          target  = Q_MMUL;
          unit_op = `BXM_MMUL_MUL;
          has_s0  = 1'b1;
          has_s1  = 1'b1;
          s1      = lp_lift;
        end
        default: begin
          target  = Q_NTT;
          unit_op = `BXM_NTT_INV;
          has_s0  = 1'b1;
        end
      endcase
    end else begin
      case (step_reg)
        3'd0: target = Q_DIN;
        default: begin
          target  = poly_reg ? Q_NONE : Q_MMUL;
          unit_op = `BXM_MMUL_PTADD;
          has_s0  = 1'b1;
          has_s1  = 1'b1;
          s1      = lp_pt;
        end
      endcase
    end
  end

  // ==========================================================================
  // Payload and scoreboard tag
  // ==========================================================================
  wire [            4:0] lp_shift = {3'd0, logn} + 5'd15;
  wire [           23:0] lp_bytes = 24'd1 << lp_shift;
  wire [`BXM_ADDR_W-1:0] offset = {{(`BXM_ADDR_W - 5) {1'b0}}, k_index} << lp_shift;
  wire [           31:0] after = {27'd0, limbs2 - 5'd1 - k_index} << lp_shift;
  wire [  `BXM_LP_W-1:0] phys_s0 = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, s0};
  wire [  `BXM_LP_W-1:0] phys_s1 = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, s1};
  wire [  `BXM_LP_W-1:0] phys_dst = lp_base + {{(`BXM_LP_W - LW) {1'b0}}, dst};

  always @(*) begin
    push_data = {`BXM_DIN_W{1'b0}};
    if (target == Q_DIN) begin
      push_data[`BXM_DIN_JOB] = job_reg;
      push_data[`BXM_DIN_KIND] = `BXM_DIN_BODYLP;
      push_data[`BXM_DIN_BODY] = (din_b || din_pt) ? `BXM_BODY_B : `BXM_BODY_A;
      push_data[`BXM_DIN_MI] = din_pt ? `BXM_MI_T : {1'b0, limb_reg};
      push_data[`BXM_DIN_LP] = phys_dst;
      push_data[`BXM_DIN_LOGN] = logn;
      push_data[`BXM_DIN_ADDR]  = (din_pt || din_b ? addr_b : addr_a) + `BXM_HDR_BYTES +
          (din_pt ? {`BXM_ADDR_W{1'b0}} : offset);
      push_data[`BXM_DIN_BYTES] = lp_bytes;
      push_data[`BXM_DIN_AFTER] = din_pt ? 32'd0 : after;
      push_data[`BXM_DIN_FIRST] = din_pt || (k_index == 5'd0);
    end else begin
      push_data[`BXM_UOP_JOB]   = job_reg;
      push_data[`BXM_UOP_OP]    = unit_op;
      push_data[`BXM_UOP_SRC0]  = phys_s0;
      push_data[`BXM_UOP_SRC1]  = has_s1 ? phys_s1 : {`BXM_LP_W{1'b0}};
      push_data[`BXM_UOP_DST]   = phys_dst;
      push_data[`BXM_UOP_MI]    = {1'b0, limb_reg};
      push_data[`BXM_UOP_LOGN]  = logn;
      push_data[`BXM_UOP_SLOT]  = slot;
      push_data[`BXM_UOP_LIMBS] = limbs;
      push_data[`BXM_UOP_IDX]   = limb_reg;
      push_data[`BXM_UOP_COUNT] = 9'd1;
    end

    push_sbt                = {`BXM_SBT_W{1'b0}};
    push_sbt[`BXM_SBT_S0V]  = has_s0;
    push_sbt[`BXM_SBT_S0LP] = s0;
    push_sbt[`BXM_SBT_S0W]  = ew_reg[s0];
    push_sbt[`BXM_SBT_S1V]  = has_s1;
    push_sbt[`BXM_SBT_S1LP] = s1;
    push_sbt[`BXM_SBT_S1W]  = ew_reg[s1];
    push_sbt[`BXM_SBT_DV]   = 1'b1;
    push_sbt[`BXM_SBT_DLP]  = dst;
    push_sbt[`BXM_SBT_DR]   = er_reg[dst];
    push_sbt[`BXM_SBT_DW]   = ew_reg[dst];
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  wire running = (state_reg == ST_RUN) && !(kill_valid && (kill_job == job_reg));
  wire ready = (target == Q_DIN) ? din_ready : (target == Q_MMUL) ? mmul_ready :
      (target == Q_NTT) ? ntt_ready : 1'b1;
  wire advance = running && ready;
  wire emit = advance && (target != Q_NONE);
  wire last_limb = (limb_reg == limbs - 4'd1);
  wire finish = advance && !pre_reg && (step_reg == last_step) && last_limb && poly_reg;
  reg [1:0] done_reg;
  integer e;

  // A request stays up for a cycle after its done pulse
  wire [1:0] offer = req & ~done_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      done_reg  <= 2'b00;
    end else begin
      done_reg <= 2'b00;
      case (state_reg)
        ST_IDLE: begin
          if (offer != 2'b00) begin
            job_reg   <= !offer[0];
            clear_reg <= {(LW + 1) {1'b0}};
            state_reg <= ST_CLEAR;
          end
        end

        ST_CLEAR: begin
          clear_reg <= clear_reg + 1'b1;
          if (kill_valid && (kill_job == job_reg)) begin
            state_reg <= ST_IDLE;
          end else if (clear_reg == LLPS_V - 1'b1) begin
            state_reg <= ST_RUN;
          end
          pre_reg  <= (op == `BXM_OP_PTADD) || pt_mul;
          poly_reg <= 1'b0;
          limb_reg <= 4'd0;
          step_reg <= 3'd0;
        end

        default: begin
          if (kill_valid && (kill_job == job_reg)) begin
            state_reg <= ST_IDLE;
          end else if (advance) begin
            if (pre_reg) begin
              pre_reg <= 1'b0;
            end else if (step_reg != last_step) begin
              step_reg <= step_reg + 3'd1;
            end else begin
              step_reg <= 3'd0;
              if (!last_limb) begin
                limb_reg <= limb_reg + 4'd1;
              end else begin
                limb_reg <= 4'd0;
                poly_reg <= 1'b1;
              end
            end
            if (finish) begin
              done_reg[job_reg] <= 1'b1;
              state_reg         <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Expansion counts, cleared one entry per cycle before a program
  always @(posedge clk) begin
    if (state_reg == ST_CLEAR) begin
      ew_reg[clear_reg[LW-1:0]] <= {CW{1'b0}};
      er_reg[clear_reg[LW-1:0]] <= {CW{1'b0}};
    end else if (emit) begin
      for (e = 0; e < `BXM_CMD_LLPS; e = e + 1) begin
        if (e[LW-1:0] == dst) begin
          ew_reg[e] <= ew_reg[e] + 1'b1;
        end
        if ((has_s0 && (e[LW-1:0] == s0)) || (has_s1 && (e[LW-1:0] == s1))) begin
          er_reg[e] <= er_reg[e] + 1'b1;
        end
      end
    end
  end

  assign done       = done_reg;
  assign push_job   = job_reg;
  assign din_valid  = running && (target == Q_DIN);
  assign mmul_valid = running && (target == Q_MMUL);
  assign ntt_valid  = running && (target == Q_NTT);
  assign comp_push  = emit && ((target == Q_MMUL) || (target == Q_NTT));

endmodule
