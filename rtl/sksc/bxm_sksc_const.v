// ============================================================================
// bxm_sksc_const.v : slot constants and folded Bsk factors for sksc
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"
`include "bxm_sksc_defs.vh"

module bxm_sksc_const #(
    parameter LMAX = 8,
    parameter MW   = 36
) (
    input  wire          clk,
    input  wire          rst,
    input  wire          start,
    input  wire          aborted,
    output wire          ready,
    output wire          busy,
    // Slot words with their place in the load
    input  wire          rsp_valid,
    input  wire [  63:0] rsp_data,
    input  wire [   3:0] rsp_segment,
    input  wire [   6:0] rsp_offset,
    // Operand selects, from the program walk registers
    input  wire [   3:0] phase,
    input  wire [   4:0] term,
    input  wire [   3:0] block,
    input  wire [   4:0] red_mu_index,
    input  wire [   4:0] red_p_index,
    // Operands, issue stage plus one
    output wire [   3:0] nb,
    output wire [MW-1:0] operand_b,
    output wire [MW-1:0] operand_alt,
    output wire [MW-1:0] addend,
    output wire [MW+4:0] red_mu,
    output wire [MW-1:0] red_p,
    output wire [MW-1:0] msk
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

  localparam [3:0] PH_S = `BXM_SKSC_PH_S;
  localparam [3:0] PH_V = `BXM_SKSC_PH_V;
  localparam [3:0] PH_W = `BXM_SKSC_PH_W;
  localparam [3:0] PH_G = `BXM_SKSC_PH_G;
  localparam [3:0] PH_O = `BXM_SKSC_PH_O;

  localparam [3:0] SEG_INFO = `BXM_SKSC_SEG_INFO;
  localparam [3:0] SEG_QMOD = `BXM_SKSC_SEG_QMOD;
  localparam [3:0] SEG_BMOD = `BXM_SKSC_SEG_BMOD;
  localparam [3:0] SEG_TW = `BXM_SKSC_SEG_TW;
  localparam [3:0] SEG_HW = `BXM_SKSC_SEG_HW;
  localparam [3:0] SEG_MAT = `BXM_SKSC_SEG_MAT;
  localparam [3:0] SEG_QINV = `BXM_SKSC_SEG_QINV;
  localparam [3:0] SEG_TQINV = `BXM_SKSC_SEG_TQINV;
  localparam [3:0] SEG_HQINV = `BXM_SKSC_SEG_HQINV;
  localparam [3:0] SEG_MBINV = `BXM_SKSC_SEG_MBINV;
  localparam [3:0] SEG_BINV = `BXM_SKSC_SEG_BINV;
  localparam [3:0] SEG_NMINV = `BXM_SKSC_SEG_NMINV;
  localparam [3:0] SEG_MBQ = `BXM_SKSC_SEG_MBQ;
  localparam [3:0] SEG_MQ = `BXM_SKSC_SEG_MQ;
  localparam [3:0] SEG_NMQ = `BXM_SKSC_SEG_NMQ;
  localparam [3:0] SEG_END = `BXM_SKSC_SEG_END;

  localparam [3:0] BSK_MSK = `BXM_BSK_MSK;
  localparam [7:0] COLS_V = `BXM_BCONV_COLS;
  localparam [4:0] LMAX_V = LMAX[4:0];
  localparam [MW-1:0] ONE = {{(MW - 1) {1'b0}}, 1'b1};

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  reg  [         3:0] nb_reg;
  reg  [      MW-1:0] mod_p_reg [ 0:NMOD-1];
  reg  [     MUW-1:0] mod_mu_reg[ 0:NMOD-1];
  reg  [      MW-1:0] tw_reg    [ 0:LMAX-1];
  reg  [      MW-1:0] hw_reg    [ 0:LMAX-1];
  reg  [      MW-1:0] mat_reg   [ 0:NMAT-1];
  reg  [      MW-1:0] qinv_reg  [ 0:NBSK-1];
  reg  [      MW-1:0] tqinv_reg [ 0:NBSK-1];
  reg  [      MW-1:0] hqinv_reg [ 0:NBSK-1];
  reg  [      MW-1:0] mbinv_reg [ 0:NBSK-1];
  reg  [      MW-1:0] binv_reg  [0:NBMAX-1];
  reg  [      MW-1:0] mbq_reg   [ 0:NMBQ-1];
  reg  [      MW-1:0] mq_reg    [ 0:LMAX-1];
  reg  [      MW-1:0] nmq_reg   [ 0:LMAX-1];

  wire [ NMOD*MW-1:0] mod_p;
  wire [NMOD*MUW-1:0] mod_mu;
  wire [ LMAX*MW-1:0] tw;
  wire [ LMAX*MW-1:0] hw;
  wire [ NMAT*MW-1:0] mat;
  wire [ NBSK*MW-1:0] tq_fold;
  wire [ NBSK*MW-1:0] h_fold;
  wire [ NBSK*MW-1:0] nq_fold;
  wire [NBMAX*MW-1:0] binv;
  wire [ NMBQ*MW-1:0] mbq;
  wire [ LMAX*MW-1:0] mq;
  wire [ LMAX*MW-1:0] nmq;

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

  assign nb  = nb_reg;
  assign msk = mod_p_reg[NMOD-1];

  // Response place
  wire loaded = (rsp_segment == SEG_END);
  wire [5:0] rsp_mod = rsp_offset[6:1] + ((rsp_segment == SEG_BMOD) ? {1'b0, LMAX_V} : 6'd0);
  wire [MW-1:0] word = rsp_data[MW-1:0];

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

  // Fold operands
  // The operands are registered before the multiply, because the table
  // selects and the subtract do not fit in front of the Barrett estimate.
  // fold_ready_reg holds off the issue for the cycle after k or op moves
  // and the cycle in which the last table word arrives.
  wire [4:0] fold_mi = LMAX_V + {1'b0, fold_k_reg};
  wire [MW-1:0] fold_p = mod_p_reg[fold_mi[MODW-1:0]];
  wire [MUW-1:0] fold_mu = mod_mu_reg[fold_mi[MODW-1:0]];
  wire [ MW-1:0] fold_a = (fold_op_reg == 2'd0) ? tqinv_reg[fold_k_reg] :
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

  // Table writes
  always @(posedge clk) begin
    if (rsp_valid) begin
      case (rsp_segment)
        SEG_INFO: nb_reg <= rsp_data[27:24];
        SEG_QMOD, SEG_BMOD: begin
          if (rsp_offset[0]) begin
            mod_mu_reg[rsp_mod[MODW-1:0]] <= rsp_data[MUW-1:0];
          end else begin
            mod_p_reg[rsp_mod[MODW-1:0]] <= word;
          end
        end
        SEG_TW:    tw_reg[rsp_offset[LW-1:0]] <= word;
        SEG_HW:    hw_reg[rsp_offset[LW-1:0]] <= word;
        SEG_MAT:   mat_reg[rsp_offset[MATW-1:0]] <= word;
        SEG_QINV:  qinv_reg[rsp_offset[3:0]] <= word;
        SEG_TQINV: tqinv_reg[rsp_offset[3:0]] <= word;
        SEG_HQINV: hqinv_reg[rsp_offset[3:0]] <= word;
        SEG_MBINV: mbinv_reg[rsp_offset[3:0]] <= word;
        SEG_BINV:  binv_reg[rsp_offset[3:0]] <= word;
        SEG_NMINV: mbinv_reg[4'd10] <= word;
        SEG_MBQ:   mbq_reg[rsp_offset[MBQW-1:0]] <= word;
        SEG_MQ:    mq_reg[rsp_offset[LW-1:0]] <= word;
        SEG_NMQ:   nmq_reg[rsp_offset[LW-1:0]] <= word;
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
      fold_k_reg     <= 4'd0;
      fold_op_reg    <= 2'd0;
      fold_busy_reg  <= 1'b0;
      fold_done_reg  <= 1'b1;
      fold_ready_reg <= 1'b0;
    end else if (start) begin
      fold_k_reg     <= 4'd0;
      fold_op_reg    <= 2'd0;
      fold_busy_reg  <= 1'b0;
      fold_done_reg  <= 1'b0;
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
  // tables
  reg ready_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= loaded && fold_done_reg;
    end
  end

  assign ready = ready_reg;
  assign busy  = fold_busy_reg;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  // The selects come from the program walk registers of the issue cycle, so
  // the operands leave this block from registers in the cycle after it.
  wire [   3:0] col = (block == nb_reg) ? BSK_MSK : block;
  wire [   7:0] mat_index = {3'd0, term} * COLS_V + {4'd0, col};
  wire [   7:0] mbq_index = {4'd0, block} * 8'd10 + {3'd0, term};
  wire          term_last = (term == {1'b0, nb_reg});

  reg  [MW-1:0] select_b;
  reg  [MW-1:0] select_alt;
  reg  [MW-1:0] select_addend;

  always @(*) begin
    select_b      = {MW{1'b0}};
    select_alt    = {MW{1'b0}};
    select_addend = {MW{1'b0}};
    case (phase)
      PH_S: begin
        select_b      = tw[block*MW+:MW];
        select_addend = hw[block*MW+:MW];
      end
      PH_V:    select_b = mat[mat_index*MW+:MW];
      PH_W: begin
        select_b      = (term == 5'd1) ? nq_fold[col*MW+:MW] : tq_fold[col*MW+:MW];
        select_addend = h_fold[col*MW+:MW];
      end
      PH_G:    select_b = term_last ? ONE : binv[term[3:0]*MW+:MW];
      PH_O: begin
        select_b   = term_last ? nmq[block*MW+:MW] : mbq[mbq_index*MW+:MW];
        select_alt = mq[block*MW+:MW];
      end
      default: ;
    endcase
  end

  // Operand and reduction registers, a stage ahead of their group copies
  reg [ MW-1:0] operand_b_reg;
  reg [ MW-1:0] operand_alt_reg;
  reg [ MW-1:0] addend_reg;
  reg [MUW-1:0] red_mu_reg;
  reg [ MW-1:0] red_p_reg;

  always @(posedge clk) begin
    operand_b_reg   <= select_b;
    operand_alt_reg <= select_alt;
    addend_reg      <= select_addend;
    red_mu_reg      <= mod_mu[red_mu_index[MODW-1:0]*MUW+:MUW];
    red_p_reg       <= mod_p[red_p_index[MODW-1:0]*MW+:MW];
  end

  assign operand_b   = operand_b_reg;
  assign operand_alt = operand_alt_reg;
  assign addend      = addend_reg;
  assign red_mu      = red_mu_reg;
  assign red_p       = red_p_reg;

  // Slot word bits and index carries that this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rsp_data[63:MUW], rsp_mod, fold_mi, red_mu_index, red_p_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
