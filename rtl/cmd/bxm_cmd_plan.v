// ============================================================================
// bxm_cmd_plan.v : micro-op of each program step
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_ksw_defs.vh"
`include "bxm_auto_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_plan (
    input  wire [      `BXM_OP_W-1:0] op,
    input  wire [                3:0] limbs,
    input  wire [                3:0] bsk,
    input  wire [                3:0] phase,
    input  wire [                4:0] i,
    input  wire [                4:0] j,
    // Loop bounds
    output reg  [                4:0] i_last,
    output reg  [                4:0] j_last,
    output reg                        phase_last,
    // Step
    output reg  [     `BXM_TGT_W-1:0] target,
    output reg  [                3:0] unit_op,
    output reg  [      `BXM_MI_W-1:0] mi,
    output reg  [                3:0] idx,
    output reg  [                8:0] count,
    output reg  [                1:0] aux_sel,
    output reg                        din_b,
    output reg                        din_pt,
    output reg  [                4:0] din_k,
    // LP sets, job-local
    output reg                        s0_v,
    output reg  [ `BXM_CMD_LLP_W-1:0] s0_lp,
    output reg  [`BXM_CMD_SETN_W-1:0] s0_n,
    output reg  [`BXM_CMD_SETS_W-1:0] s0_st,
    output reg                        s1_v,
    output reg  [ `BXM_CMD_LLP_W-1:0] s1_lp,
    output reg  [`BXM_CMD_SETN_W-1:0] s1_n,
    output reg  [`BXM_CMD_SETS_W-1:0] s1_st,
    output reg                        s2_v,
    output reg  [ `BXM_CMD_LLP_W-1:0] s2_lp,
    output reg                        d_v,
    output reg  [ `BXM_CMD_LLP_W-1:0] d_lp,
    output reg  [`BXM_CMD_SETN_W-1:0] d_n,
    output reg  [`BXM_CMD_SETS_W-1:0] d_st
);

  localparam LW = `BXM_CMD_LLP_W;

  // ==========================================================================
  // Sizes and local LP map
  // ==========================================================================
  wire [LW-1:0] l = {3'd0, limbs};
  wire [LW-1:0] nb = {3'd0, bsk};
  wire [LW-1:0] n = l + nb;
  wire [LW-1:0] l2 = {l[LW-2:0], 1'b0};
  wire [LW-1:0] n2 = {n[LW-2:0], 1'b0};
  wire [LW-1:0] n3 = n2 + n;
  wire [LW-1:0] iw = {2'd0, i};
  wire [LW-1:0] jw = {2'd0, j};
  wire          upper = (iw >= l);
  wire [LW-1:0] limb_i = upper ? iw - l : iw;
  wire [   4:0] l_last = {1'b0, limbs} - 5'd1;
  wire [   4:0] l2_last = {limbs, 1'b0} - 5'd1;
  wire [   4:0] n_last = n[4:0] - 5'd1;

  wire          is_add = (op == `BXM_OP_ADD) || (op == `BXM_OP_SUB);
  wire          is_ptadd = (op == `BXM_OP_PTADD);
  wire          is_ptmul = (op == `BXM_OP_PTMUL);
  wire          is_drop = (op == `BXM_OP_MODDROP);
  wire          is_rot = (op == `BXM_OP_ROTATE);

  // Multiply: c0, c1, d0, d1 of n LPs each, tensor in place over c0, c1, d0
  wire [LW-1:0] x1 = n;
  wire [LW-1:0] y0 = n2;
  wire [LW-1:0] y1 = n3;

  // Key switch: digit sources, two digit buffers and the accumulator pairs.
  // A rotation keeps its digits where c1 and c0 were. A multiply keeps them in
  // d1's q part and e2's Bsk part, and its accumulators start on an even
  // offset from the end of the tensor so that no pair spans LPs of two
  // histories.
  wire          mul_double = (bsk >= limbs);
  wire [LW-1:0] ks_src = is_rot ? l2 : y0;
  wire [LW-1:0] ks_dg0 = is_rot ? l : y1;
  wire [LW-1:0] ks_dg1 = is_rot ? {LW{1'b0}} : (mul_double ? y0 + l : y1);
  wire [LW-1:0] ks_acc = is_rot ? {l[LW-3:0], 2'd0} : y1 + l + {6'd0, bsk[0]};

  // Modulus index of LP k of an n-LP polynomial, q limbs then B then m_sk
  function automatic [4:0] poly_mi;
    input [LW-1:0] k;
    input [LW-1:0] lq;
    input [LW-1:0] nbk;
    begin
      if (k < lq) begin
        poly_mi = k[4:0];
      end else if (k - lq == nbk - 1'b1) begin
        poly_mi = `BXM_MI_MSK;
      end else begin
        poly_mi = `BXM_MI_B0 + k[4:0] - lq[4:0];
      end
    end
  endfunction

  // Target prime of key-switch limb t, P first
  function automatic [4:0] target_mi;
    input [4:0] t;
    begin
      target_mi = (t == 5'd0) ? `BXM_MI_P : t - 5'd1;
    end
  endfunction

  // ==========================================================================
  // Programs
  // ==========================================================================
  // Key switch, step t of the loop transforms and streams target limb t and
  // inverse transforms the accumulators of t - 1, so the next digits are
  // transformed while the key MAC runs.
  wire [LW-1:0] ks_dg = i[0] ? ks_dg1 : ks_dg0;
  wire [LW-1:0] ks_acc_now = ks_acc + {iw[LW-2:0], 1'b0};
  wire [LW-1:0] ks_acc_inv = ks_acc_now - 7'd2 + {6'd0, j[0] ^ limbs[0]};
  wire          ks_fwd = (iw <= l) && (jw < l);
  wire          ks_stream = (iw <= l) && (jw == l);
  wire          ks_mac = (iw <= l) && (jw == l + 7'd1);
  wire          ks_inv = (iw != 7'd0) && (jw >= l + 7'd2);

  // Mod-down of limb j of component i by P
  wire [LW-1:0] md_acc = ks_acc + {jw[LW-2:0], 1'b0} + 7'd2 + {6'd0, i[0]};
  wire [LW-1:0] md_plp = ks_acc + {6'd0, i[0]};

  // Multiply polynomials in forward NTT order, c1, d1, c0, d0
  reg  [LW-1:0] mul_base;
  always @(*) begin
    case (i[1:0])
      2'd0:    mul_base = x1;
      2'd1:    mul_base = y1;
      2'd2:    mul_base = {LW{1'b0}};
      default: mul_base = y0;
    endcase
  end

  // Ingest block, c1 and d1 in the first phase, c0 and d0 in the second
  wire [LW-1:0] ingest_base = (upper ? y0 : {LW{1'b0}}) + ((phase == 4'd0) ? n : {LW{1'b0}});

  // e2, then e1 and e0
  wire          tail_one = (phase == 4'd4);
  wire [LW-1:0] tail_base = tail_one ? y0 : (i[0] ? {LW{1'b0}} : x1);

  always @(*) begin
    i_last     = 5'd0;
    j_last     = 5'd0;
    phase_last = 1'b1;
    target     = `BXM_TGT_NONE;
    unit_op    = 4'd0;
    mi         = limb_i[4:0];
    idx        = limb_i[3:0];
    count      = 9'd1;
    aux_sel    = `BXM_AUX_NONE;
    din_b      = 1'b0;
    din_pt     = 1'b0;
    din_k      = i;
    s0_v       = 1'b0;
    s0_lp      = iw;
    s0_n       = 4'd1;
    s0_st      = 5'd1;
    s1_v       = 1'b0;
    s1_lp      = {LW{1'b0}};
    s1_n       = 4'd1;
    s1_st      = 5'd1;
    s2_v       = 1'b0;
    s2_lp      = {LW{1'b0}};
    d_v        = 1'b1;
    d_lp       = iw;
    d_n        = 4'd1;
    d_st       = 5'd1;

    if (is_add) begin
      // a + b per limb into a
      i_last = l2_last;
      j_last = 5'd2;
      case (j)
        5'd0: target = `BXM_TGT_DIN;
        5'd1: begin
          target = `BXM_TGT_DIN;
          din_b  = 1'b1;
          d_lp   = l2 + iw;
        end
        default: begin
          target  = `BXM_TGT_MMUL;
          unit_op = (op == `BXM_OP_SUB) ? `BXM_MMUL_SUB : `BXM_MMUL_ADD;
          s0_v    = 1'b1;
          s1_v    = 1'b1;
          s1_lp   = l2 + iw;
        end
      endcase

    end else if ((is_ptadd || is_ptmul) && (phase == 4'd0)) begin
      phase_last = 1'b0;
      target     = `BXM_TGT_DIN;
      din_b      = 1'b1;
      din_pt     = 1'b1;
      din_k      = 5'd0;
      mi         = `BXM_MI_T;
      d_lp       = l2;

    end else if (is_ptadd) begin
      // c0 + Delta m, c1 ingested unchanged
      i_last = l2_last;
      j_last = 5'd1;
      if (j == 5'd0) begin
        target = `BXM_TGT_DIN;
      end else if (!upper) begin
        target  = `BXM_TGT_MMUL;
        unit_op = `BXM_MMUL_PTADD;
        s0_v    = 1'b1;
        s1_v    = 1'b1;
        s1_lp   = l2;
      end

    end else if (is_ptmul) begin
      // lift per limb, then NTT, product and INTT of both polynomials
      i_last = l2_last;
      j_last = 5'd4;
      case (j)
        5'd0: begin
          target  = upper ? `BXM_TGT_NONE : `BXM_TGT_NTT;
          unit_op = `BXM_NTT_FWD_LIFT;
          s0_v    = 1'b1;
          s0_lp   = l2;
          d_lp    = l2 + 7'd1 + iw;
        end
        5'd1: target = `BXM_TGT_DIN;
        5'd3: begin
          target  = `BXM_TGT_MMUL;
          unit_op = `BXM_MMUL_MUL;
          s0_v    = 1'b1;
          s1_v    = 1'b1;
          s1_lp   = l2 + 7'd1 + limb_i;
        end
        default: begin
          target  = `BXM_TGT_NTT;
          unit_op = (j == 5'd2) ? `BXM_NTT_FWD : `BXM_NTT_INV;
          s0_v    = 1'b1;
        end
      endcase

    end else if (is_drop && (phase == 4'd0)) begin
      phase_last = 1'b0;
      i_last     = l2_last;
      target     = `BXM_TGT_DIN;

    end else if (is_drop) begin
      // limb j of polynomial i by q_(l-1), in place
      i_last  = 5'd1;
      j_last  = l_last - 5'd1;
      target  = `BXM_TGT_KSW;
      unit_op = `BXM_KSW_MODDROP;
      mi      = j;
      idx     = j[3:0];
      s0_v    = 1'b1;
      s0_lp   = (i[0] ? l : {LW{1'b0}}) + jw;
      s1_v    = 1'b1;
      s1_lp   = (i[0] ? l : {LW{1'b0}}) + l - 7'd1;
      d_lp    = s0_lp;

    end else if (is_rot && (phase == 4'd1)) begin
      // c1 then c0 into fresh LPs
      phase_last = 1'b0;
      i_last     = 5'd1;
      j_last     = l_last;
      target     = `BXM_TGT_AUTO;
      unit_op    = `BXM_AUTO_MAP;
      aux_sel    = `BXM_AUX_GALOIS;
      mi         = j;
      idx        = j[3:0];
      s0_v       = 1'b1;
      s0_lp      = (i[0] ? {LW{1'b0}} : l) + jw;
      d_lp       = (i[0] ? l2 + l : l2) + jw;

    end else if ((is_rot && (phase == 4'd0)) || (!is_rot && (phase <= 4'd1))) begin
      // ingest, a multiply places each polynomial in its n-LP block
      phase_last = 1'b0;
      i_last     = l2_last;
      target     = `BXM_TGT_DIN;
      if (!is_rot) begin
        // c1 and d1 first, each followed by its bconv once the last limb is
        // in. The queues are short, so bconv placed after the whole ingest
        // would not start until the ingest is almost done.
        j_last = 5'd1;
        din_b  = upper;
        din_k  = (phase == 4'd0 ? {1'b0, limbs} : 5'd0) + limb_i[4:0];
        d_lp   = ingest_base + limb_i;
        if (j != 5'd0) begin
          target  = (limb_i == l - 7'd1) ? `BXM_TGT_BCONV : `BXM_TGT_NONE;
          unit_op = `BXM_BCONV_MAP;
          mi      = 5'd0;
          idx     = 4'd0;
          s0_v    = 1'b1;
          s0_lp   = ingest_base;
          s0_n    = limbs;
          d_lp    = ingest_base + l;
          d_n     = bsk;
        end
      end

    end else if ((is_rot && (phase == 4'd2)) || (!is_rot && (phase == 4'd7))) begin
      phase_last = 1'b0;
      i_last     = l_last + 5'd2;
      j_last     = l_last + 5'd4;
      idx        = i[3:0];
      mi         = target_mi(i);
      s0_v       = 1'b1;
      s0_lp      = ks_dg;
      d_lp       = ks_dg + jw;
      if (ks_fwd) begin
        target  = `BXM_TGT_NTT;
        unit_op = `BXM_NTT_FWD_RED;
        idx     = j[3:0];
        s0_lp   = ks_src + jw;
      end else if (ks_stream) begin
        target  = `BXM_TGT_KSW;
        unit_op = `BXM_KSW_KSTREAM;
        aux_sel = `BXM_AUX_KEY;
        s0_n    = limbs;
        d_v     = 1'b0;
      end else if (ks_mac) begin
        target  = `BXM_TGT_MMUL;
        unit_op = `BXM_MMUL_KEYMAC;
        count   = {5'd0, limbs};
        s0_n    = limbs;
        d_lp    = ks_acc_now;
        d_n     = 4'd2;
      end else if (ks_inv) begin
        target  = `BXM_TGT_NTT;
        unit_op = `BXM_NTT_INV;
        mi      = target_mi(i - 5'd1);
        s0_lp   = ks_acc_inv;
        d_lp    = ks_acc_inv;
      end

    end else if (is_rot || (phase == 4'd8)) begin
      // mod-down of limb j of component i, in place over the joined term
      i_last  = 5'd1;
      j_last  = l_last;
      target  = `BXM_TGT_KSW;
      unit_op = (is_rot && i[0]) ? `BXM_KSW_MODDOWN : `BXM_KSW_MODDOWN_ADD;
      aux_sel = `BXM_AUX_PLP;
      mi      = j;
      idx     = j[3:0];
      s0_v    = 1'b1;
      s0_lp   = md_acc;
      s1_v    = !(is_rot && i[0]);
      s1_lp   = is_rot ? l2 + l + jw : (i[0] ? x1 : {LW{1'b0}}) + jw;
      s2_v    = 1'b1;
      s2_lp   = md_plp;
      d_lp    = s1_v ? s1_lp : md_acc;

    end else if (phase == 4'd2) begin
      // forward NTT of c1, d1, c0 and d0, bconv went out with the ingest
      phase_last = 1'b0;
      i_last     = 5'd3;
      j_last     = n_last;
      target     = `BXM_TGT_NTT;
      unit_op    = `BXM_NTT_FWD;
      mi         = poly_mi(jw, l, nb);
      idx        = j[3:0];
      s0_v       = 1'b1;
      s0_lp      = mul_base + jw;
      d_lp       = mul_base + jw;

    end else if (phase == 4'd3) begin
      // c0 d0, c0 d1 + c1 d0, c1 d1 per LP, over c0, c1 and d0. The inverse
      // transform of each e2 LP follows its tensor step, because the queues are
      // short and a later push would leave bxm_ntt idle for the whole tensor.
      phase_last = 1'b0;
      i_last     = n_last;
      j_last     = 5'd1;
      mi         = poly_mi(iw, l, nb);
      idx        = i[3:0];
      s0_v       = 1'b1;
      if (j == 5'd0) begin
        target  = `BXM_TGT_MMUL;
        unit_op = `BXM_MMUL_TENSOR;
        count   = {2'd0, n};
        s0_lp   = iw;
        s0_n    = 4'd2;
        s0_st   = n[4:0];
        s1_v    = 1'b1;
        s1_lp   = y0 + iw;
        s1_n    = 4'd2;
        s1_st   = n[4:0];
        d_lp    = iw;
        d_n     = 4'd3;
        d_st    = n[4:0];
      end else begin
        target  = `BXM_TGT_NTT;
        unit_op = `BXM_NTT_INV;
        s0_lp   = y0 + iw;
        d_lp    = y0 + iw;
      end

    end else if (phase == 4'd5) begin
      // e1 and e0, e2 was inverse transformed with the tensor
      phase_last = 1'b0;
      i_last     = 5'd1;
      j_last     = n_last;
      target     = `BXM_TGT_NTT;
      unit_op    = `BXM_NTT_INV;
      mi         = poly_mi(jw, l, nb);
      idx        = j[3:0];
      s0_v       = 1'b1;
      s0_lp      = tail_base + jw;
      d_lp       = tail_base + jw;

    end else begin
      // Scale and convert back to q in place. bxm_sksc reads a row of every
      // source LP before it writes that row, so the q part can be overwritten.
      phase_last = 1'b0;
      i_last     = tail_one ? 5'd0 : 5'd1;
      target     = `BXM_TGT_SKSC;
      unit_op    = `BXM_SKSC_SCALE;
      mi         = 5'd0;
      idx        = 4'd0;
      s0_v       = 1'b1;
      s0_lp      = tail_base;
      s0_n       = limbs;
      s1_v       = 1'b1;
      s1_lp      = tail_base + l;
      s1_n       = bsk;
      d_lp       = tail_base;
      d_n        = limbs;
    end
  end

endmodule
