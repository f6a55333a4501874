// ============================================================================
// bxm_sksc_const.v : slot constants and folded Bsk factors for sksc
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"

module bxm_sksc_const #(
    parameter LMAX = 8,
    parameter MW   = 36
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire                                    start,
    input  wire                                    job,
    input  wire                                    kill_valid,
    input  wire                                    kill_job,
    input  wire [                             2:0] slot,
    input  wire [                             3:0] limbs,
    output wire                                    ready,
    output wire                                    quiet,
    // Slot constants
    output wire                                    c_req_valid,
    input  wire                                    c_req_ready,
    output wire [                            14:0] c_req_addr,
    input  wire                                    c_rsp_valid,
    input  wire [                            63:0] c_rsp_data,
    // Tables
    output wire [                             3:0] nb,
    output wire [    (LMAX+`BXM_BSK_COUNT)*MW-1:0] mod_p,
    output wire [(LMAX+`BXM_BSK_COUNT)*(MW+5)-1:0] mod_mu,
    output wire [                     LMAX*MW-1:0] tw,
    output wire [                     LMAX*MW-1:0] hw,
    output wire [     `BXM_BCONV_COLS*LMAX*MW-1:0] mat,
    output wire [           `BXM_BSK_COUNT*MW-1:0] tq_fold,
    output wire [           `BXM_BSK_COUNT*MW-1:0] h_fold,
    output wire [           `BXM_BSK_COUNT*MW-1:0] nq_fold,
    output wire [         `BXM_SLOT_NB_MAX*MW-1:0] binv,
    output wire [    `BXM_SLOT_NB_MAX*LMAX*MW-1:0] mbq,
    output wire [                     LMAX*MW-1:0] mq,
    output wire [                     LMAX*MW-1:0] nmq
);

  // --------------------------------------------------------------------------
  // Sizes and codes
  // --------------------------------------------------------------------------
  localparam integer NBSK = `BXM_BSK_COUNT;
  localparam integer NBMAX = `BXM_SLOT_NB_MAX;
  localparam integer NMOD = LMAX + NBSK;
  localparam integer NMAT = `BXM_BCONV_COLS * LMAX;
  localparam integer NMBQ = NBMAX * LMAX;
  localparam integer MUW = MW + 5;
  localparam integer MODW = $clog2(NMOD);
  localparam integer LW = $clog2(LMAX);
  localparam integer MATW = $clog2(NMAT);
  localparam integer MBQW = $clog2(NMBQ);

  localparam [3:0] SEG_INFO = 4'd0;
  localparam [3:0] SEG_QMOD = 4'd1;
  localparam [3:0] SEG_BMOD = 4'd2;
  localparam [3:0] SEG_TW = 4'd3;
  localparam [3:0] SEG_HW = 4'd4;
  localparam [3:0] SEG_MAT = 4'd5;
  localparam [3:0] SEG_QINV = 4'd6;
  localparam [3:0] SEG_TQINV = 4'd7;
  localparam [3:0] SEG_HQINV = 4'd8;
  localparam [3:0] SEG_MBINV = 4'd9;
  localparam [3:0] SEG_BINV = 4'd10;
  localparam [3:0] SEG_NMINV = 4'd11;
  localparam [3:0] SEG_MBQ = 4'd12;
  localparam [3:0] SEG_MQ = 4'd13;
  localparam [3:0] SEG_NMQ = 4'd14;
  localparam [3:0] SEG_END = 4'd15;

  localparam [11:0] MOD_BASE = `BXM_SLOT_MOD_BASE;
  localparam [4:0] MI_B0 = `BXM_MI_B0;
  localparam [4:0] MI_MSK = `BXM_MI_MSK;
  localparam [4:0] LMAX_V = LMAX[4:0];
  localparam [6:0] NMAT_V = NMAT[6:0];
  localparam [6:0] NMBQ_V = NMBQ[6:0];

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  reg [    3:0] nb_reg;
  reg [ MW-1:0] mod_p_reg [ 0:NMOD-1];
  reg [MUW-1:0] mod_mu_reg[ 0:NMOD-1];
  reg [ MW-1:0] tw_reg    [ 0:LMAX-1];
  reg [ MW-1:0] hw_reg    [ 0:LMAX-1];
  reg [ MW-1:0] mat_reg   [ 0:NMAT-1];
  reg [ MW-1:0] qinv_reg  [ 0:NBSK-1];
  reg [ MW-1:0] tqinv_reg [ 0:NBSK-1];
  reg [ MW-1:0] hqinv_reg [ 0:NBSK-1];
  reg [ MW-1:0] mbinv_reg [ 0:NBSK-1];
  reg [ MW-1:0] binv_reg  [0:NBMAX-1];
  reg [ MW-1:0] mbq_reg   [ 0:NMBQ-1];
  reg [ MW-1:0] mq_reg    [ 0:LMAX-1];
  reg [ MW-1:0] nmq_reg   [ 0:LMAX-1];

  genvar index;
  generate
    for (index = 0; index < NMOD; index = index + 1) begin : g_mod
      assign mod_p[index*MW+:MW]    = mod_p_reg[index];
      assign mod_mu[index*MUW+:MUW] = mod_mu_reg[index];
    end
    for (index = 0; index < LMAX; index = index + 1) begin : g_limb
      assign tw[index*MW+:MW]  = tw_reg[index];
      assign hw[index*MW+:MW]  = hw_reg[index];
      assign mq[index*MW+:MW]  = mq_reg[index];
      assign nmq[index*MW+:MW] = nmq_reg[index];
    end
    for (index = 0; index < NMAT; index = index + 1) begin : g_mat
      assign mat[index*MW+:MW] = mat_reg[index];
    end
    for (index = 0; index < NBSK; index = index + 1) begin : g_bsk
      assign tq_fold[index*MW+:MW] = tqinv_reg[index];
      assign h_fold[index*MW+:MW]  = hqinv_reg[index];
      assign nq_fold[index*MW+:MW] = qinv_reg[index];
    end
    for (index = 0; index < NBMAX; index = index + 1) begin : g_b
      assign binv[index*MW+:MW] = binv_reg[index];
    end
    for (index = 0; index < NMBQ; index = index + 1) begin : g_mbq
      assign mbq[index*MW+:MW] = mbq_reg[index];
    end
  endgenerate

  assign nb = nb_reg;

  // --------------------------------------------------------------------------
  // Segment table
  // --------------------------------------------------------------------------
  function [6:0] seg_length;
    input [3:0] seg;
    begin
      case (seg)
        SEG_INFO:  seg_length = 7'd1;
        SEG_QMOD:  seg_length = {1'b0, LMAX_V, 1'b0};
        SEG_BMOD:  seg_length = 7'd22;
        SEG_TW:    seg_length = {2'b00, LMAX_V};
        SEG_HW:    seg_length = {2'b00, LMAX_V};
        SEG_MAT:   seg_length = NMAT_V;
        SEG_QINV:  seg_length = 7'd11;
        SEG_TQINV: seg_length = 7'd11;
        SEG_HQINV: seg_length = 7'd11;
        SEG_MBINV: seg_length = 7'd10;
        SEG_BINV:  seg_length = 7'd10;
        SEG_NMINV: seg_length = 7'd1;
        SEG_MBQ:   seg_length = NMBQ_V;
        default:   seg_length = {2'b00, LMAX_V};
      endcase
    end
  endfunction

  // Abort
  // The kill comes straight from the unit's ports, because no request may
  // start in the cycle after a kill. A kill in the cycle of the start is
  // matched against the job being started.
  reg job_reg;

  always @(posedge clk) begin
    if (start) job_reg <= job;
  end

  wire        abort = kill_valid && (kill_job == (start ? job : job_reg));

  wire        loaded;
  wire        loader_quiet;
  wire        aborted;
  wire [ 3:0] cq_seg;
  wire [ 6:0] cq_off;
  wire [11:0] cq_lvl;
  wire [ 3:0] cr_seg;
  wire [ 6:0] cr_off;
  wire [ 4:0] cq_bsk = cq_off[5:1];
  wire [ 4:0] cq_bsk_mi = (cq_bsk == 5'd10) ? MI_MSK : MI_B0 + cq_bsk;
  reg  [11:0] cq_word;

  always @(*) begin
    case (cq_seg)
      SEG_INFO:  cq_word = `BXM_SLOT_W_INFO;
      SEG_QMOD:  cq_word = MOD_BASE + {cq_off[6:1], 5'd0} + {11'd0, cq_off[0]};
      SEG_BMOD:  cq_word = MOD_BASE + {2'b00, cq_bsk_mi, 5'd0} + {11'd0, cq_off[0]};
      SEG_TW:    cq_word = cq_lvl + `BXM_LREC_SKSC_TW;
      SEG_HW:    cq_word = cq_lvl + `BXM_LREC_SKSC_HW;
      SEG_MAT:   cq_word = cq_lvl + `BXM_LREC_BCONV_MAT;
      SEG_QINV:  cq_word = cq_lvl + `BXM_LREC_SKSC_QINV;
      SEG_TQINV: cq_word = cq_lvl + `BXM_LREC_SKSC_TQINV;
      SEG_HQINV: cq_word = cq_lvl + `BXM_LREC_SKSC_HQINV;
      SEG_MBINV: cq_word = cq_lvl + `BXM_LREC_SKSC_MBINV;
      SEG_BINV:  cq_word = cq_lvl + `BXM_LREC_SKSC_BINV_MSK;
      SEG_NMINV: cq_word = cq_lvl + `BXM_LREC_SKSC_NMINV_MSK;
      SEG_MBQ:   cq_word = cq_lvl + `BXM_LREC_SKSC_MB_Q;
      SEG_MQ:    cq_word = cq_lvl + `BXM_LREC_SKSC_M_Q;
      default:   cq_word = cq_lvl + `BXM_LREC_SKSC_NM_Q;
    endcase
  end

  bxm_slot_loader #(
      .SEGMENTS(SEG_END)
  ) u_loader (
      .clk           (clk),
      .rst           (rst),
      .start         (start),
      .abort         (abort),
      .slot          (slot),
      .limbs         (limbs),
      .loaded        (loaded),
      .aborted       (aborted),
      .quiet         (loader_quiet),
      .req_segment   (cq_seg),
      .req_offset    (cq_off),
      .req_level_word(cq_lvl),
      .req_length    (seg_length(cq_seg)),
      .req_word      (cq_word),
      .rsp_segment   (cr_seg),
      .rsp_offset    (cr_off),
      .rsp_length    (seg_length(cr_seg)),
      .c_req_valid   (c_req_valid),
      .c_req_ready   (c_req_ready),
      .c_req_addr    (c_req_addr),
      .c_rsp_valid   (c_rsp_valid)
  );

  wire [5:0] cr_mod = cr_off[6:1] + ((cr_seg == SEG_BMOD) ? {1'b0, LMAX_V} : 6'd0);
  wire [MW-1:0] word = c_rsp_data[MW-1:0];

  // --------------------------------------------------------------------------
  // Folded factors
  // --------------------------------------------------------------------------
  // Each Bsk factor that multiplies f_k is folded into the three constants
  // of f_k, one modular multiply at a time, so f_k itself is never stored.
  reg [3:0] fold_k_reg;
  reg [1:0] fold_op_reg;
  reg fold_busy_reg;
  reg fold_done_reg;
  reg fold_ready_reg;
  reg [MW-1:0] fold_p_reg;
  reg [MUW-1:0] fold_mu_reg;
  reg [MW-1:0] fold_a_reg;
  reg [MW-1:0] fold_b_reg;

  // Operand select
  // The operands are registered before the multiply, because the table
  // selects and the subtract do not fit in front of the Barrett estimate.
  // fold_ready_reg holds off the issue for the cycle after k or op moves
  // and the cycle in which the last table word arrives.
  wire [4:0] fold_mi = LMAX_V + {1'b0, fold_k_reg};
  wire [MW-1:0] fold_p = mod_p_reg[fold_mi[MODW-1:0]];
  wire [MUW-1:0] fold_mu = mod_mu_reg[fold_mi[MODW-1:0]];
  wire [MW-1:0] fold_a = (fold_op_reg == 2'd0) ? tqinv_reg[fold_k_reg] :
                         (fold_op_reg == 2'd1) ? hqinv_reg[fold_k_reg] :
                         fold_p - qinv_reg[fold_k_reg];
  wire fold_issue = loaded && fold_ready_reg && !fold_done_reg && !fold_busy_reg && !aborted;
  wire fold_valid;
  wire [MW-1:0] fold_r;

  always @(posedge clk) begin
    fold_p_reg  <= fold_p;
    fold_mu_reg <= fold_mu;
    fold_a_reg  <= fold_a;
    fold_b_reg  <= mbinv_reg[fold_k_reg];
  end

  bxm_mulred #(
      .MW(MW)
  ) u_fold (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (fold_p_reg),
      .mu       (fold_mu_reg),
      .in_valid (fold_issue),
      .in_a     (fold_a_reg),
      .in_b     (fold_b_reg),
      .out_valid(fold_valid),
      .out_r    (fold_r)
  );

  always @(posedge clk) begin
    if (c_rsp_valid) begin
      case (cr_seg)
        SEG_INFO: nb_reg <= c_rsp_data[27:24];
        SEG_QMOD, SEG_BMOD: begin
          if (cr_off[0]) begin
            mod_mu_reg[cr_mod[MODW-1:0]] <= c_rsp_data[MUW-1:0];
          end else begin
            mod_p_reg[cr_mod[MODW-1:0]] <= word;
          end
        end
        SEG_TW:    tw_reg[cr_off[LW-1:0]] <= word;
        SEG_HW:    hw_reg[cr_off[LW-1:0]] <= word;
        SEG_MAT:   mat_reg[cr_off[MATW-1:0]] <= word;
        SEG_QINV:  qinv_reg[cr_off[3:0]] <= word;
        SEG_TQINV: tqinv_reg[cr_off[3:0]] <= word;
        SEG_HQINV: hqinv_reg[cr_off[3:0]] <= word;
        SEG_MBINV: mbinv_reg[cr_off[3:0]] <= word;
        SEG_BINV:  binv_reg[cr_off[3:0]] <= word;
        SEG_NMINV: mbinv_reg[4'd10] <= word;
        SEG_MBQ:   mbq_reg[cr_off[MBQW-1:0]] <= word;
        SEG_MQ:    mq_reg[cr_off[LW-1:0]] <= word;
        SEG_NMQ:   nmq_reg[cr_off[LW-1:0]] <= word;
        default:   ;
      endcase
    end
    if (fold_valid) begin
      case (fold_op_reg)
        2'd0:    tqinv_reg[fold_k_reg] <= fold_r;
        2'd1:    hqinv_reg[fold_k_reg] <= fold_r;
        default: qinv_reg[fold_k_reg] <= fold_r;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Fold control
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      fold_k_reg    <= 4'd0;
      fold_op_reg   <= 2'd0;
      fold_busy_reg <= 1'b0;
      fold_done_reg <= 1'b1;
      fold_ready_reg <= 1'b0;
    end else if (start) begin
      fold_k_reg    <= 4'd0;
      fold_op_reg   <= 2'd0;
      fold_busy_reg <= 1'b0;
      fold_done_reg <= 1'b0;
      fold_ready_reg <= 1'b0;
    end else begin
      fold_ready_reg <= loaded;
      if (fold_issue) fold_busy_reg <= 1'b1;
      if (fold_valid) begin
        fold_busy_reg  <= 1'b0;
        fold_ready_reg <= 1'b0;
        if (fold_op_reg != 2'd2) begin
          fold_op_reg <= fold_op_reg + 2'd1;
        end else begin
          fold_op_reg <= 2'd0;
          fold_k_reg  <= fold_k_reg + 4'd1;
          if (fold_k_reg == 4'd10) fold_done_reg <= 1'b1;
        end
      end
    end
  end

  // Ready leaves a flop, cleared by a start so it never shows the last job's
  // tables. Quiet stays combinational, because a request taken in the cycle
  // of a kill must hold the unit in its flush.
  reg ready_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= loaded && fold_done_reg;
    end
  end

  assign ready = ready_reg;
  assign quiet = loader_quiet && !fold_busy_reg;

  // Slot word bits and index carries that this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, c_rsp_data[63:MUW], cr_mod, fold_mi};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
