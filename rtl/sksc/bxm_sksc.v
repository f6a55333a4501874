// ============================================================================
// bxm_sksc.v : t/q scale and round, Shenoy-Kumaresan Bsk to q
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"
`include "bxm_sksc_defs.vh"

module bxm_sksc #(
    parameter LANES     = 64,
    parameter MAC_LANES = 64,
    parameter LMAX      = 8,
    parameter MW        = 36
) (
    input  wire                     clk,
    input  wire                     rst,
    // Micro-ops
    input  wire                     uop_valid,
    output wire                     uop_ready,
    input  wire [   `BXM_UOP_W-1:0] uop,
    output wire                     uop_done,
    input  wire                     kill_valid,
    input  wire                     kill_job,
    output wire                     kill_ack,
    // Scratchpad
    output wire                     req_valid,
    input  wire                     req_ready,
    output wire                     req_write,
    output wire                     req_mode,
    output wire                     req_job,
    output wire [    `BXM_LP_W-1:0] req_lp,
    output wire [              9:0] req_row,
    output wire [              1:0] req_logn,
    output wire [LANES*`BXM_MW-1:0] req_wdata,
    input  wire                     rd_valid,
    input  wire [LANES*`BXM_MW-1:0] rd_data,
    // Slot constants
    output wire                     c_req_valid,
    input  wire                     c_req_ready,
    output wire [             14:0] c_req_addr,
    input  wire                     c_rsp_valid,
    input  wire [             63:0] c_rsp_data
);

  // --------------------------------------------------------------------------
  // Sizes and codes
  // --------------------------------------------------------------------------
  localparam integer SLOTS = 8;
  localparam integer NBSK = `BXM_BSK_COUNT;
  localparam integer NBMAX = `BXM_SLOT_NB_MAX;
  localparam integer NMAT = `BXM_BCONV_COLS * LMAX;
  localparam integer NMBQ = NBMAX * LMAX;
  localparam integer XROWS = LMAX + NBSK;
  localparam integer XAW = $clog2(XROWS * SLOTS);
  localparam integer YAW = $clog2(LMAX * SLOTS);
  localparam integer WAW = $clog2(NBSK * SLOTS);
  localparam integer MROW_W = MAC_LANES * MW;
  localparam integer MUW = MW + 5;
  localparam integer PIPE = 13;
  localparam integer SLOT_LAST_I = SLOTS - 1;


  // Program phases
  localparam [3:0] PH_WAIT = `BXM_SKSC_PH_WAIT;
  localparam [3:0] PH_S = `BXM_SKSC_PH_S;
  localparam [3:0] PH_DRAIN = `BXM_SKSC_PH_DRAIN;
  localparam [3:0] PH_V = `BXM_SKSC_PH_V;
  localparam [3:0] PH_W = `BXM_SKSC_PH_W;
  localparam [3:0] PH_G = `BXM_SKSC_PH_G;
  localparam [3:0] PH_O = `BXM_SKSC_PH_O;
  localparam [3:0] PH_FINISH = `BXM_SKSC_PH_FINISH;

  // Constant segments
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
  localparam [3:0] SEG_END = `BXM_SKSC_SEG_END;

  // Operand sources
  localparam [2:0] SRC_X = 3'd0;
  localparam [2:0] SRC_Y = 3'd1;
  localparam [2:0] SRC_V = 3'd2;
  localparam [2:0] SRC_W = 3'd3;
  localparam [2:0] SRC_G = 3'd4;

  // Result destinations
  localparam [2:0] DST_NONE = 3'd0;
  localparam [2:0] DST_Y = 3'd1;
  localparam [2:0] DST_V = 3'd2;
  localparam [2:0] DST_W = 3'd3;
  localparam [2:0] DST_G = 3'd4;
  localparam [2:0] DST_OUT = 3'd5;

  localparam [3:0] BSK_MSK = `BXM_BSK_MSK;
  localparam [4:0] LMAX_V = LMAX[4:0];
  localparam [2:0] SLOT_LAST = SLOT_LAST_I[2:0];
  localparam [11:0] MOD_BASE = `BXM_SLOT_MOD_BASE;
  localparam [4:0] MI_B0 = `BXM_MI_B0;
  localparam [4:0] MI_MSK = `BXM_MI_MSK;
  localparam [6:0] NMAT_V = NMAT[6:0];
  localparam [6:0] NMBQ_V = NMBQ[6:0];

  // Pipeline record fields
  localparam integer R_VALID = 0;
  localparam integer R_FIRST = 1;
  localparam integer R_LAST = 2;
  localparam integer R_REDUCE = 3;
  localparam integer R_DST = 4;
  localparam integer R_IDX = 7;
  localparam integer R_SLOT = 12;
  localparam integer R_BUF = 15;
  localparam integer R_MI = 16;
  localparam integer R_SRC = 21;
  localparam integer REC_W = 24;

  // --------------------------------------------------------------------------
  // Micro-op control
  // --------------------------------------------------------------------------
  wire accept;
  wire kill_hit;
  wire run_start;
  wire running;
  wire flushing;
  wire job;
  wire c_ready;
  wire wr_last;
  wire quiet;

  bxm_uop_control u_control (
      .clk        (clk),
      .rst        (rst),
      .uop_valid  (uop_valid),
      .uop_ready  (uop_ready),
      .uop_job    (uop[`BXM_UOP_JOB]),
      .uop_done   (uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (kill_ack),
      .const_ready(c_ready),
      .finish     (wr_last),
      .quiet      (quiet),
      .accept     (accept),
      .kill_hit   (kill_hit),
      .run_start  (run_start),
      .running    (running),
      .flushing   (flushing),
      .job        (job)
  );

  // --------------------------------------------------------------------------
  // Micro-op registers
  // --------------------------------------------------------------------------
  reg  [          1:0] logn_reg;
  reg  [`BXM_LP_W-1:0] src0_reg;
  reg  [`BXM_LP_W-1:0] src1_reg;
  reg  [`BXM_LP_W-1:0] dst_reg;
  reg  [          4:0] limbs_reg;
  reg  [          9:0] batch_last_reg;

  wire [          3:0] uop_limbs = uop[`BXM_UOP_LIMBS];
  wire [         15:0] uop_coefs = 16'd4096 << uop[`BXM_UOP_LOGN];
  wire [         15:0] uop_batches = uop_coefs >> $clog2(SLOTS * MAC_LANES);

  always @(posedge clk) begin
    if (accept) begin
      logn_reg       <= uop[`BXM_UOP_LOGN];
      src0_reg       <= uop[`BXM_UOP_SRC0];
      src1_reg       <= uop[`BXM_UOP_SRC1];
      dst_reg        <= uop[`BXM_UOP_DST];
      limbs_reg      <= {1'b0, uop_limbs};
      batch_last_reg <= uop_batches[9:0] - 10'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Constant requests
  // --------------------------------------------------------------------------
  // The slot loader stays beside the micro-op control, so the kill and the
  // constant port reach it without crossing a block pin. The constant block
  // takes each response with its place in the load from the registers below
  // and the loader, and its ready is ignored while the start is in its flop.
  wire           loader_quiet;
  wire           loader_loaded;
  wire           const_aborted;
  wire           const_ready;
  wire           const_busy;
  wire [    3:0] const_nb;
  wire [ MW-1:0] const_operand_b;
  wire [ MW-1:0] const_operand_alt;
  wire [ MW-1:0] const_addend;
  wire [MUW-1:0] const_red_mu;
  wire [ MW-1:0] const_red_p;
  wire [ MW-1:0] const_msk;
  wire [    3:0] cq_seg;
  wire [    6:0] cq_off;
  wire [   11:0] cq_lvl;
  wire [    3:0] cr_seg;
  wire [    6:0] cr_off;
  wire [    4:0] cq_bsk = cq_off[5:1];
  wire [    4:0] cq_bsk_mi = (cq_bsk == 5'd10) ? MI_MSK : MI_B0 + cq_bsk;
  reg  [   11:0] cq_word;

  reg            const_start_reg;
  reg  [    2:0] const_slot_reg;
  reg  [    3:0] const_limbs_reg;
  reg            c_rsp_valid_reg;
  reg  [   63:0] c_rsp_data_reg;
  reg  [    3:0] nb_reg;

  always @(posedge clk) begin
    if (rst) begin
      const_start_reg <= 1'b0;
      c_rsp_valid_reg <= 1'b0;
    end else begin
      const_start_reg <= accept;
      c_rsp_valid_reg <= c_rsp_valid;
    end
  end

  always @(posedge clk) begin
    const_slot_reg  <= uop[`BXM_UOP_SLOT];
    const_limbs_reg <= uop_limbs;
    c_rsp_data_reg  <= c_rsp_data;
    nb_reg          <= const_nb;
  end

  assign c_ready = const_ready && !const_start_reg;

  // Segment table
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

  // Loader, aborted by a kill of the held job
  bxm_slot_loader #(
      .SEGMENTS(SEG_END)
  ) u_loader (
      .clk           (clk),
      .rst           (rst),
      .start         (const_start_reg),
      .abort         (kill_hit),
      .slot          (const_slot_reg),
      .limbs         (const_limbs_reg),
      .loaded        (loader_loaded),
      .aborted       (const_aborted),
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
      .c_rsp_valid   (c_rsp_valid_reg)
  );

  // --------------------------------------------------------------------------
  // Program walk
  // --------------------------------------------------------------------------
  reg  [3:0] phase_reg;
  reg  [3:0] after_drain_reg;
  reg  [9:0] batch_reg;
  reg  [3:0] block_reg;
  reg  [2:0] slot_idx_reg;
  reg  [4:0] term_reg;
  reg        prev_red_reg;
  reg  [4:0] prev_mi_reg;

  wire       x_full;
  wire       out_room;
  wire       io_idle;

  wire [4:0] l_last = limbs_reg - 5'd1;
  wire [3:0] v_col = (block_reg == nb_reg) ? BSK_MSK : block_reg;
  wire [3:0] w_col = (block_reg == nb_reg) ? BSK_MSK : block_reg;

  reg        op_valid;
  reg  [2:0] op_src;
  reg  [2:0] op_dst;
  reg  [4:0] op_idx;
  reg        op_buf;
  reg        op_first;
  reg        op_last;
  reg        op_reduce;
  reg  [4:0] op_mi;
  reg        op_end;

  always @(*) begin
    op_valid  = 1'b0;
    op_src    = SRC_X;
    op_dst    = DST_NONE;
    op_idx    = term_reg;
    op_buf    = 1'b0;
    op_first  = 1'b1;
    op_last   = 1'b1;
    op_reduce = 1'b1;
    op_mi     = {1'b0, block_reg};
    op_end    = 1'b1;
    case (phase_reg)
      // s_i = e_i t (q/q_i)^-1 + h (q/q_i)^-1 mod q_i
      PH_S: begin
        op_valid = 1'b1;
        op_idx   = {1'b0, block_reg};
        op_dst   = DST_Y;
      end
      // v_k = sum_i s_i [q/q_i]_(m_k)
      PH_V: begin
        op_valid = 1'b1;
        op_src   = SRC_Y;
        op_first = (term_reg == 5'd0);
        op_last  = (term_reg == l_last);
        op_end   = op_last;
        op_buf   = block_reg[0];
        op_mi    = LMAX_V + {1'b0, v_col};
        op_dst   = op_last ? DST_V : DST_NONE;
      end
      // w_j from e_j and v_j with the folded factors, and the m_sk share of gamma
      PH_W: begin
        op_valid = 1'b1;
        op_first = (term_reg == 5'd0);
        op_last  = (term_reg == 5'd1);
        op_end   = op_last;
        op_src   = op_last ? SRC_V : SRC_X;
        op_idx   = op_last ? {1'b0, block_reg} : LMAX_V + {1'b0, block_reg};
        op_buf   = block_reg[0];
        op_mi    = LMAX_V + {1'b0, w_col};
        op_dst   = op_last ? DST_W : DST_NONE;
      end
      // gamma through m_sk, the last term carries the m_sk share with weight one
      PH_G: begin
        op_valid = 1'b1;
        op_src   = SRC_W;
        op_first = (term_reg == 5'd0);
        op_last  = (term_reg == {1'b0, nb_reg});
        op_end   = op_last;
        op_mi    = LMAX_V + {1'b0, BSK_MSK};
        op_dst   = op_last ? DST_G : DST_NONE;
      end
      // out_i = sum_j w_j [M/b_j]_(q_i) - gamma [M]_(q_i)
      PH_O: begin
        op_valid = out_room;
        op_first = (term_reg == 5'd0);
        op_last  = (term_reg == {1'b0, nb_reg});
        op_end   = op_last;
        op_src   = op_last ? SRC_G : SRC_W;
        op_dst   = op_last ? DST_OUT : DST_NONE;
      end
      default: ;
    endcase
  end

  // A reduction whose modulus differs from the one issued a cycle earlier
  // waits one cycle, because the reducer reads p in two successive stages.
  wire bubble = op_reduce && op_last && prev_red_reg && (prev_mi_reg != op_mi);
  wire issue = running && op_valid && !bubble;
  wire slot_end = issue && op_end && (slot_idx_reg == SLOT_LAST);
  wire x_release = slot_end && (phase_reg == PH_W) && (block_reg == nb_reg);
  wire out_issue = issue && (op_dst == DST_OUT);

  reg [REC_W-1:0] pipe_reg[1:PIPE];
  reg [MW-1:0] addend_reg[2:6];
  reg pipe_busy;
  integer busy_stage;
  integer stage;
  integer addend_stage;

  always @(*) begin
    pipe_busy = 1'b0;
    for (busy_stage = 1; busy_stage <= PIPE; busy_stage = busy_stage + 1) begin
      pipe_busy = pipe_busy | pipe_reg[busy_stage][R_VALID];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg    <= PH_WAIT;
      prev_red_reg <= 1'b0;
      for (stage = 1; stage <= PIPE; stage = stage + 1) begin
        pipe_reg[stage] <= {REC_W{1'b0}};
      end
    end else begin
      prev_red_reg <= issue && op_reduce && op_last;
      prev_mi_reg <= op_mi;

      // Record pipeline
      pipe_reg[1] <= {
        op_src, op_mi, op_buf, slot_idx_reg, op_idx, op_dst, op_reduce, op_last, op_first, issue
      };
      for (stage = 2; stage <= PIPE; stage = stage + 1) begin
        pipe_reg[stage] <= pipe_reg[stage-1];
      end

      if (accept) begin
        phase_reg    <= PH_WAIT;
        batch_reg    <= 10'd0;
        block_reg    <= 4'd0;
        slot_idx_reg <= 3'd0;
        term_reg     <= 5'd0;
      end else if (running) begin
        if (issue) begin
          if (!op_end) begin
            term_reg <= term_reg + 5'd1;
          end else begin
            term_reg     <= 5'd0;
            slot_idx_reg <= slot_idx_reg + 3'd1;
          end
        end

        case (phase_reg)
          PH_WAIT: begin
            if (x_full) begin
              phase_reg <= PH_S;
              block_reg <= 4'd0;
            end
          end
          PH_S: begin
            if (slot_end) begin
              block_reg <= block_reg + 4'd1;
              if ({1'b0, block_reg} == l_last) begin
                phase_reg       <= PH_DRAIN;
                after_drain_reg <= PH_V;
                block_reg       <= 4'd0;
              end
            end
          end
          PH_DRAIN: begin
            if (!pipe_busy) phase_reg <= after_drain_reg;
          end
          // The w step of limb k follows the sums of limb k + 1, by which time
          // every v_k has left the reducer. The v buffer alternates for the
          // same reason.
          PH_V: begin
            if (slot_end) begin
              if (block_reg == 4'd0) begin
                block_reg <= 4'd1;
              end else begin
                phase_reg <= PH_W;
                block_reg <= block_reg - 4'd1;
              end
            end
          end
          PH_W: begin
            if (slot_end) begin
              if (block_reg == nb_reg) begin
                phase_reg       <= PH_DRAIN;
                after_drain_reg <= PH_G;
              end else if (block_reg == nb_reg - 4'd1) begin
                block_reg <= nb_reg;
              end else begin
                phase_reg <= PH_V;
                block_reg <= block_reg + 4'd2;
              end
            end
          end
          PH_G: begin
            if (slot_end) begin
              phase_reg <= PH_O;
              block_reg <= 4'd0;
            end
          end
          PH_O: begin
            if (slot_end) begin
              block_reg <= block_reg + 4'd1;
              if ({1'b0, block_reg} == l_last) begin
                batch_reg <= batch_reg + 10'd1;
                phase_reg <= (batch_reg == batch_last_reg) ? PH_FINISH : PH_WAIT;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Addend delay, from its register in the constant block
  always @(posedge clk) begin
    addend_reg[2] <= const_addend;
    for (addend_stage = 3; addend_stage <= 6; addend_stage = addend_stage + 1) begin
      addend_reg[addend_stage] <= addend_reg[addend_stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline stages seen by the lanes
  // --------------------------------------------------------------------------
  // The working buffers are read a stage after the issue and the slices
  // register their operands, so a lane starts its product at the issue stage
  // plus three and returns its result at the issue stage plus 13.
  wire [REC_W-1:0] rec1 = pipe_reg[1];
  wire [REC_W-1:0] rec2 = pipe_reg[2];
  wire [REC_W-1:0] rec6 = pipe_reg[6];
  wire [REC_W-1:0] rec7 = pipe_reg[7];
  wire [REC_W-1:0] rec8 = pipe_reg[8];
  wire [REC_W-1:0] rec12 = pipe_reg[12];
  wire [REC_W-1:0] rec13 = pipe_reg[13];

  wire [      2:0] s1_src = rec1[R_SRC+:3];
  wire             s7_red = rec7[R_VALID] && rec7[R_LAST] && rec7[R_REDUCE];
  wire             s8_red = rec8[R_VALID] && rec8[R_LAST] && rec8[R_REDUCE];
  wire [      4:0] red_mu_mi = rec6[R_MI+:5];
  wire             s12_done = rec12[R_VALID] && rec12[R_LAST] && rec12[R_REDUCE];
  wire [      2:0] s12_dst = rec12[R_DST+:3];
  wire             s13_done = rec13[R_VALID] && rec13[R_LAST] && rec13[R_REDUCE];
  wire [      2:0] s13_dst = rec13[R_DST+:3];
  wire [      2:0] s13_slot = rec13[R_SLOT+:3];
  wire [      4:0] s13_idx = rec13[R_IDX+:5];

  // The p index is formed a cycle early, from stages 7 and 8, so that it
  // reaches the constant block from a register.
  reg  [      4:0] red_p_mi_reg;

  always @(posedge clk) begin
    red_p_mi_reg <= s7_red ? rec7[R_MI+:5] : rec8[R_MI+:5];
  end

  // --------------------------------------------------------------------------
  // Constant block
  // --------------------------------------------------------------------------
  // The block is placed apart from this logic, so every input it takes from
  // here leaves a register. It selects the operands of the issue cycle from
  // the walk registers and returns them from its own registers, a stage
  // ahead of their group copies, as it does the reduction constants.
  reg const_rst_reg;

  (* keep *)
  always @(posedge clk) begin
    const_rst_reg <= rst;
  end

  bxm_sksc_const #(
      .LMAX(LMAX),
      .MW  (MW)
  ) u_const (
      .clk         (clk),
      .rst         (const_rst_reg),
      .start       (const_start_reg),
      .aborted     (const_aborted),
      .ready       (const_ready),
      .busy        (const_busy),
      .rsp_valid   (c_rsp_valid_reg),
      .rsp_data    (c_rsp_data_reg),
      .rsp_segment (cr_seg),
      .rsp_offset  (cr_off),
      .phase       (phase_reg),
      .term        (term_reg),
      .block       (block_reg),
      .red_mu_index(red_mu_mi),
      .red_p_index (red_p_mi_reg),
      .nb          (const_nb),
      .operand_b   (const_operand_b),
      .operand_alt (const_operand_alt),
      .addend      (const_addend),
      .red_mu      (const_red_mu),
      .red_p       (const_red_p),
      .msk         (const_msk)
  );

  // --------------------------------------------------------------------------
  // Working buffers of the s_i and the w_j
  // --------------------------------------------------------------------------
  // Reads are registered after the issue, so the buffers and the input
  // buffer deliver their rows at the stage where the group registers deliver
  // the selects.
  reg           x_read_reg;
  reg           y_read_reg;
  reg           w_read_reg;
  reg           x_release_reg;
  reg [XAW-1:0] x_rd_addr_reg;
  reg [YAW-1:0] y_rd_addr_reg;
  reg [WAW-1:0] w_rd_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      x_read_reg    <= 1'b0;
      y_read_reg    <= 1'b0;
      w_read_reg    <= 1'b0;
      x_release_reg <= 1'b0;
    end else begin
      x_read_reg    <= issue && (op_src == SRC_X);
      y_read_reg    <= issue && (op_src == SRC_Y);
      w_read_reg    <= issue && (op_src == SRC_W);
      x_release_reg <= x_release;
    end
  end

  always @(posedge clk) begin
    x_rd_addr_reg <= {op_idx[XAW-4:0], slot_idx_reg};
    y_rd_addr_reg <= {op_idx[YAW-4:0], slot_idx_reg};
    w_rd_addr_reg <= {op_idx[WAW-4:0], slot_idx_reg};
  end

  wire              y_write = s13_done && (s13_dst == DST_Y);
  wire              y_read = y_read_reg;
  wire              w_write = s13_done && (s13_dst == DST_W);
  wire              w_read = w_read_reg;
  wire [MROW_W-1:0] y_rd_data;
  wire [MROW_W-1:0] w_rd_data;
  wire [MROW_W-1:0] x_rd_data;
  wire [MROW_W-1:0] lane_out;

  bxm_ram_sp #(
      .WIDTH(MROW_W),
      .DEPTH(LMAX * SLOTS),
      .AW   (YAW)
  ) u_y_ram (
      .clk  (clk),
      .en   (y_write || y_read),
      .we   (y_write),
      .addr (y_write ? {s13_idx[YAW-4:0], s13_slot} : y_rd_addr_reg),
      .wdata(lane_out),
      .rdata(y_rd_data)
  );

  bxm_ram_sp #(
      .WIDTH(MROW_W),
      .DEPTH(NBSK * SLOTS),
      .AW   (WAW)
  ) u_w_ram (
      .clk  (clk),
      .en   (w_write || w_read),
      .we   (w_write),
      .addr (w_write ? {s13_idx[WAW-4:0], s13_slot} : w_rd_addr_reg),
      .wdata(lane_out),
      .rdata(w_rd_data)
  );

  // --------------------------------------------------------------------------
  // Slice groups
  // --------------------------------------------------------------------------
  localparam integer SLICE_GROUP = 4;
  localparam integer GROUPS = (MAC_LANES + SLICE_GROUP - 1) / SLICE_GROUP;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * SLICE_GROUP;
      localparam integer LEFT = MAC_LANES - FIRST;
      localparam integer SLICES = (LEFT < SLICE_GROUP) ? LEFT : SLICE_GROUP;

      bxm_sksc_group #(
          .SLICES(SLICES),
          .MW    (MW)
      ) u_group (
          .clk        (clk),
          .rst        (rst),
          .src_x      (s1_src == SRC_X),
          .src_y      (s1_src == SRC_Y),
          .src_v      (s1_src == SRC_V),
          .src_w      (s1_src == SRC_W),
          .src_slot   (rec1[R_SLOT+:3]),
          .src_buf    (rec1[R_BUF]),
          .operand_b  (const_operand_b),
          .operand_alt(const_operand_alt),
          .mul_valid  (rec2[R_VALID]),
          .acc_valid  (rec6[R_VALID]),
          .acc_first  (rec6[R_FIRST]),
          .addend     (addend_reg[6]),
          .red_valid  (s8_red),
          .red_mu     (const_red_mu),
          .red_p      (const_red_p),
          .msk        (const_msk),
          .v_write    (s12_done && (s12_dst == DST_V)),
          .gamma_write(s12_done && (s12_dst == DST_G)),
          .write_slot (rec12[R_SLOT+:3]),
          .write_buf  (rec12[R_BUF]),
          .x_data     (x_rd_data[FIRST*MW+:SLICES*MW]),
          .y_data     (y_rd_data[FIRST*MW+:SLICES*MW]),
          .w_data     (w_rd_data[FIRST*MW+:SLICES*MW]),
          .out_r      (lane_out[FIRST*MW+:SLICES*MW])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Scratchpad side
  // --------------------------------------------------------------------------

  bxm_bconv_io #(
      .LANES    (LANES),
      .MAC_LANES(MAC_LANES),
      .MW       (MW),
      .SLOTS    (SLOTS),
      .XROWS    (XROWS),
      .XAW      (XAW)
  ) u_io (
      .clk        (clk),
      .rst        (rst),
      .start      (run_start),
      .flush      (flushing),
      .job        (job),
      .logn       (logn_reg),
      .rd_base_a  (src0_reg),
      .rd_count_a (limbs_reg),
      .rd_base_b  (src1_reg),
      .rd_count_b ({1'b0, nb_reg} + 5'd1),
      .rd_index_b (LMAX_V),
      .wr_base    (dst_reg),
      .wr_count   (limbs_reg),
      .x_full     (x_full),
      .x_release  (x_release_reg),
      .x_rd_en    (x_read_reg),
      .x_rd_addr  (x_rd_addr_reg),
      .x_rd_data  (x_rd_data),
      .out_reserve(out_issue),
      .out_room   (out_room),
      .out_valid  (s13_done && (s13_dst == DST_OUT) && running),
      .out_data   (lane_out),
      .wr_last    (wr_last),
      .idle       (io_idle),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_write  (req_write),
      .req_mode   (req_mode),
      .req_job    (req_job),
      .req_lp     (req_lp),
      .req_row    (req_row),
      .req_logn   (req_logn),
      .req_wdata  (req_wdata),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data)
  );

  assign quiet = io_idle && !pipe_busy && loader_quiet && !const_busy;

  // Fields that this unit leaves unread. The constant block finds the end of
  // the load from the response segment itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_W-1:46], uop[`BXM_UOP_MI], uop[`BXM_UOP_OP],
                     uop_coefs, uop_batches[15:10], s13_idx, loader_loaded};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
