// ============================================================================
// bxm_bconv_const.v : slot constants for the fast base conversion
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"

module bxm_bconv_const #(
    parameter LMAX = 8,
    parameter MW   = 36
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire                                    start,
    input  wire                                    abort,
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
    output wire [                             5:0] log_mt,
    output wire [    (LMAX+`BXM_BSK_COUNT)*MW-1:0] mod_p,
    output wire [(LMAX+`BXM_BSK_COUNT)*(MW+5)-1:0] mod_mu,
    output wire [                     LMAX*MW-1:0] ycoef,
    output wire [     `BXM_BCONV_COLS*LMAX*MW-1:0] mat,
    output wire [                          MW-1:0] nqinv,
    output wire [           `BXM_BSK_COUNT*MW-1:0] qbsk,
    output wire [           `BXM_BSK_COUNT*MW-1:0] mtinv
);

  // --------------------------------------------------------------------------
  // Sizes and codes
  // --------------------------------------------------------------------------
  localparam integer NBSK = `BXM_BSK_COUNT;
  localparam integer NMOD = LMAX + NBSK;
  localparam integer NMAT = `BXM_BCONV_COLS * LMAX;
  localparam integer MUW = MW + 5;
  localparam integer MODW = $clog2(NMOD);
  localparam integer LW = $clog2(LMAX);
  localparam integer MATW = $clog2(NMAT);

  localparam [3:0] SEG_INFO = 4'd0;
  localparam [3:0] SEG_QMOD = 4'd1;
  localparam [3:0] SEG_BMOD = 4'd2;
  localparam [3:0] SEG_Y = 4'd3;
  localparam [3:0] SEG_MAT = 4'd4;
  localparam [3:0] SEG_NQINV = 4'd5;
  localparam [3:0] SEG_QBSK = 4'd6;
  localparam [3:0] SEG_MTINV = 4'd7;
  localparam [3:0] SEG_END = 4'd8;

  localparam [11:0] MOD_BASE = `BXM_SLOT_MOD_BASE;
  localparam [4:0] MI_B0 = `BXM_MI_B0;
  localparam [4:0] MI_MSK = `BXM_MI_MSK;
  localparam [4:0] LMAX_V = LMAX[4:0];
  localparam [6:0] NMAT_V = NMAT[6:0];

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  reg [    3:0] nb_reg;
  reg [    5:0] log_mt_reg;
  reg [ MW-1:0] mod_p_reg  [0:NMOD-1];
  reg [MUW-1:0] mod_mu_reg [0:NMOD-1];
  reg [ MW-1:0] ycoef_reg  [0:LMAX-1];
  reg [ MW-1:0] mat_reg    [0:NMAT-1];
  reg [ MW-1:0] nqinv_reg;
  reg [ MW-1:0] qbsk_reg   [0:NBSK-1];
  reg [ MW-1:0] mtinv_reg  [0:NBSK-1];

  genvar index;
  generate
    for (index = 0; index < NMOD; index = index + 1) begin : g_mod
      assign mod_p[index*MW+:MW]    = mod_p_reg[index];
      assign mod_mu[index*MUW+:MUW] = mod_mu_reg[index];
    end
    for (index = 0; index < LMAX; index = index + 1) begin : g_limb
      assign ycoef[index*MW+:MW] = ycoef_reg[index];
    end
    for (index = 0; index < NMAT; index = index + 1) begin : g_mat
      assign mat[index*MW+:MW] = mat_reg[index];
    end
    for (index = 0; index < NBSK; index = index + 1) begin : g_bsk
      assign qbsk[index*MW+:MW]  = qbsk_reg[index];
      assign mtinv[index*MW+:MW] = mtinv_reg[index];
    end
  endgenerate

  assign nb     = nb_reg;
  assign log_mt = log_mt_reg;
  assign nqinv  = nqinv_reg;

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
        SEG_Y:     seg_length = {2'b00, LMAX_V};
        SEG_MAT:   seg_length = NMAT_V;
        SEG_NQINV: seg_length = 7'd1;
        default:   seg_length = 7'd11;
      endcase
    end
  endfunction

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
      SEG_Y:     cq_word = cq_lvl + `BXM_LREC_BCONV_Y;
      SEG_MAT:   cq_word = cq_lvl + `BXM_LREC_BCONV_MAT;
      SEG_NQINV: cq_word = cq_lvl + `BXM_LREC_NEG_QINV_MT;
      SEG_QBSK:  cq_word = cq_lvl + `BXM_LREC_Q_MOD_BSK;
      default:   cq_word = cq_lvl + `BXM_LREC_MTINV_BSK;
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

  always @(posedge clk) begin
    if (c_rsp_valid) begin
      case (cr_seg)
        SEG_INFO: begin
          nb_reg     <= c_rsp_data[27:24];
          log_mt_reg <= c_rsp_data[37:32];
        end
        SEG_QMOD, SEG_BMOD: begin
          if (cr_off[0]) begin
            mod_mu_reg[cr_mod[MODW-1:0]] <= c_rsp_data[MUW-1:0];
          end else begin
            mod_p_reg[cr_mod[MODW-1:0]] <= word;
          end
        end
        SEG_Y:     ycoef_reg[cr_off[LW-1:0]] <= word;
        SEG_MAT:   mat_reg[cr_off[MATW-1:0]] <= word;
        SEG_NQINV: nqinv_reg <= word;
        SEG_QBSK:  qbsk_reg[cr_off[3:0]] <= word;
        SEG_MTINV: mtinv_reg[cr_off[3:0]] <= word;
        default:   ;
      endcase
    end
  end

  assign ready = loaded;
  assign quiet = loader_quiet;

  // Slot word bits and index carries that this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, c_rsp_data[63:MUW], cr_mod, aborted};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
