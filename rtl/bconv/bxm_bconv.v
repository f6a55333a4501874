// ============================================================================
// bxm_bconv.v : fast base conversion q to Bsk with the m~ step
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"

module bxm_bconv #(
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
  localparam integer NMOD = LMAX + `BXM_BSK_COUNT;
  localparam integer NMAT = `BXM_BCONV_COLS * LMAX;
  localparam integer XAW = $clog2(LMAX * SLOTS);
  localparam integer MROW_W = MAC_LANES * MW;
  localparam integer PIPE = 12;
  localparam integer NBSK = `BXM_BSK_COUNT;
  localparam integer MUW = MW + 5;
  localparam integer MODW = $clog2(NMOD);


  // Program phases
  localparam [3:0] PH_WAIT = 4'd0;
  localparam [3:0] PH_Y = 4'd1;
  localparam [3:0] PH_DRAIN = 4'd2;
  localparam [3:0] PH_T = 4'd3;
  localparam [3:0] PH_R = 4'd4;
  localparam [3:0] PH_K = 4'd5;
  localparam [3:0] PH_F = 4'd6;
  localparam [3:0] PH_FINISH = 4'd7;

  // Operand sources
  localparam [2:0] SRC_X = 3'd0;
  localparam [2:0] SRC_Y = 3'd1;
  localparam [2:0] SRC_RPRE = 3'd2;
  localparam [2:0] SRC_R = 3'd3;
  localparam [2:0] SRC_Z = 3'd4;

  // Result destinations
  localparam [2:0] DST_NONE = 3'd0;
  localparam [2:0] DST_Y = 3'd1;
  localparam [2:0] DST_RPRE = 3'd2;
  localparam [2:0] DST_R = 3'd3;
  localparam [2:0] DST_Z = 3'd4;
  localparam [2:0] DST_OUT = 3'd5;

  localparam [3:0] BSK_MSK = `BXM_BSK_MSK;
  localparam [3:0] COL_MT = `BXM_BCONV_COLS - 1;
  localparam [7:0] COLS_V = `BXM_BCONV_COLS;
  localparam integer SLOT_LAST_I = SLOTS - 1;
  localparam [4:0] LMAX_V = LMAX[4:0];
  localparam [2:0] SLOT_LAST = SLOT_LAST_I[2:0];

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
  localparam integer REC_W = 21;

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
  reg  [ 4:0] limbs_reg;

  wire [ 3:0] uop_limbs = uop[`BXM_UOP_LIMBS];
  wire [15:0] uop_coefs = 16'd4096 << uop[`BXM_UOP_LOGN];
  wire [15:0] uop_batches = uop_coefs >> $clog2(SLOTS * MAC_LANES);

  always @(posedge clk) begin
    if (accept) begin
      limbs_reg <= {1'b0, uop_limbs};
    end
  end

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  wire                c_quiet;
  wire [         3:0] nb;
  wire [         5:0] log_mt;
  wire [ NMOD*MW-1:0] mod_p;
  wire [NMOD*MUW-1:0] mod_mu;
  wire [ LMAX*MW-1:0] ycoef;
  wire [ NMAT*MW-1:0] mat;
  wire [      MW-1:0] nqinv;
  wire [ NBSK*MW-1:0] qbsk;
  wire [ NBSK*MW-1:0] mtinv;

  bxm_bconv_const #(
      .LMAX(LMAX),
      .MW  (MW)
  ) u_const (
      .clk        (clk),
      .rst        (rst),
      .start      (accept),
      .abort      (kill_hit),
      .slot       (uop[`BXM_UOP_SLOT]),
      .limbs      (uop_limbs),
      .ready      (c_ready),
      .quiet      (c_quiet),
      .c_req_valid(c_req_valid),
      .c_req_ready(c_req_ready),
      .c_req_addr (c_req_addr),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data),
      .nb         (nb),
      .log_mt     (log_mt),
      .mod_p      (mod_p),
      .mod_mu     (mod_mu),
      .ycoef      (ycoef),
      .mat        (mat),
      .nqinv      (nqinv),
      .qbsk       (qbsk),
      .mtinv      (mtinv)
  );

  // --------------------------------------------------------------------------
  // Program walk
  // --------------------------------------------------------------------------
  reg  [   3:0] phase_reg;
  reg  [   9:0] batch_reg;
  reg  [   9:0] batch_last_reg;
  reg  [   3:0] block_reg;
  reg  [   3:0] fblock_reg;
  reg  [   2:0] slot_idx_reg;
  reg  [   4:0] term_reg;
  reg           prev_red_reg;
  reg  [   4:0] prev_mi_reg;
  reg  [MW-1:0] operand_b_reg;

  wire          x_full;
  wire          out_room;
  wire          io_idle;

  wire [   4:0] l_last = limbs_reg - 5'd1;
  wire [   3:0] k_col = (block_reg == nb) ? BSK_MSK : block_reg;
  wire [   3:0] f_col = (fblock_reg == nb) ? BSK_MSK : fblock_reg;
  wire [   7:0] mat_row = {3'd0, term_reg} * COLS_V;
  wire [   7:0] mt_index = mat_row + {4'd0, COL_MT};
  wire [   7:0] k_index = mat_row + {4'd0, k_col};

  reg           op_valid;
  reg  [   2:0] op_src;
  reg  [   2:0] op_dst;
  reg  [   4:0] op_idx;
  reg           op_buf;
  reg           op_first;
  reg           op_last;
  reg           op_reduce;
  reg  [   4:0] op_mi;
  reg  [MW-1:0] op_b;
  reg           op_end;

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
    op_b      = {MW{1'b0}};
    op_end    = 1'b1;
    case (phase_reg)
      PH_Y: begin
        op_valid = 1'b1;
        op_idx   = {1'b0, block_reg};
        op_dst   = DST_Y;
        op_b     = ycoef[block_reg*MW+:MW];
      end
      // Sums modulo m~ bypass the reducer and keep their low bits
      PH_T: begin
        op_valid  = 1'b1;
        op_src    = SRC_Y;
        op_first  = (term_reg == 5'd0);
        op_last   = (term_reg == l_last);
        op_end    = op_last;
        op_reduce = 1'b0;
        op_dst    = op_last ? DST_RPRE : DST_NONE;
        op_b      = mat[mt_index*MW+:MW];
      end
      PH_R: begin
        op_valid  = 1'b1;
        op_src    = SRC_RPRE;
        op_reduce = 1'b0;
        op_dst    = DST_R;
        op_b      = nqinv;
      end
      PH_K: begin
        op_valid = 1'b1;
        op_first = (term_reg == 5'd0);
        op_last  = (term_reg == limbs_reg);
        op_end   = op_last;
        op_src   = op_last ? SRC_R : SRC_Y;
        op_buf   = block_reg[0];
        op_mi    = LMAX_V + {1'b0, k_col};
        op_dst   = op_last ? DST_Z : DST_NONE;
        op_b     = op_last ? qbsk[k_col*MW+:MW] : mat[k_index*MW+:MW];
      end
      PH_F: begin
        op_valid = out_room;
        op_src   = SRC_Z;
        op_buf   = fblock_reg[0];
        op_mi    = LMAX_V + {1'b0, f_col};
        op_dst   = DST_OUT;
        op_b     = mtinv[f_col*MW+:MW];
      end
      default: ;
    endcase
  end

  // A reduction whose modulus differs from the one issued a cycle earlier
  // waits one cycle, because the reducer reads p in two successive stages.
  wire bubble = op_reduce && op_last && prev_red_reg && (prev_mi_reg != op_mi);
  wire issue = running && op_valid && !bubble;
  wire slot_end = issue && op_end && (slot_idx_reg == SLOT_LAST);
  wire x_release = slot_end && (phase_reg == PH_Y) && ({1'b0, block_reg} == l_last);

  reg [REC_W-1:0] pipe_reg[1:PIPE];
  reg pipe_busy;
  integer busy_stage;
  integer stage;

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
        op_mi, op_buf, slot_idx_reg, op_idx, op_dst, op_reduce, op_last, op_first, issue
      };
      for (stage = 2; stage <= PIPE; stage = stage + 1) begin
        pipe_reg[stage] <= pipe_reg[stage-1];
      end

      if (accept) begin
        phase_reg      <= PH_WAIT;
        batch_reg      <= 10'd0;
        batch_last_reg <= uop_batches[9:0] - 10'd1;
        block_reg      <= 4'd0;
        fblock_reg     <= 4'd0;
        slot_idx_reg   <= 3'd0;
        term_reg       <= 5'd0;
      end else if (running) begin
        // Slot loop outside, term loop inside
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
              phase_reg <= PH_Y;
              block_reg <= 4'd0;
            end
          end
          PH_Y: begin
            if (slot_end) begin
              block_reg <= block_reg + 4'd1;
              if ({1'b0, block_reg} == l_last) phase_reg <= PH_DRAIN;
            end
          end
          PH_DRAIN: begin
            if (!pipe_busy) phase_reg <= PH_T;
          end
          PH_T: begin
            if (slot_end) phase_reg <= PH_R;
          end
          PH_R: begin
            if (slot_end) begin
              phase_reg <= PH_K;
              block_reg <= 4'd0;
            end
          end
          // The m~^-1 step of limb k follows the sums of limb k + 1, by which
          // time every z_k has left the reducer, so no wait is needed. The z
          // buffer alternates between limbs for the same reason.
          PH_K: begin
            if (slot_end) begin
              if (block_reg == 4'd0) begin
                block_reg <= 4'd1;
              end else begin
                phase_reg  <= PH_F;
                fblock_reg <= block_reg - 4'd1;
              end
            end
          end
          PH_F: begin
            if (slot_end) begin
              if (fblock_reg == nb) begin
                batch_reg <= batch_reg + 10'd1;
                phase_reg <= (batch_reg == batch_last_reg) ? PH_FINISH : PH_WAIT;
              end else if (block_reg == nb) begin
                fblock_reg <= nb;
              end else begin
                phase_reg <= PH_K;
                block_reg <= block_reg + 4'd1;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    operand_b_reg <= op_b;
  end

  // --------------------------------------------------------------------------
  // Pipeline stages seen by the lanes
  // --------------------------------------------------------------------------
  // The slices register their operand, so a lane starts its product at the
  // issue stage plus two and returns its result at the issue stage plus 12.
  wire [REC_W-1:0] rec1 = pipe_reg[1];
  wire [REC_W-1:0] rec5 = pipe_reg[5];
  wire [REC_W-1:0] rec7 = pipe_reg[7];
  wire [REC_W-1:0] rec11 = pipe_reg[11];
  wire [REC_W-1:0] rec12 = pipe_reg[12];

  wire             s7_done = rec7[R_VALID] && rec7[R_LAST];
  wire             s7_red = s7_done && rec7[R_REDUCE];
  wire [      2:0] s7_dst = rec7[R_DST+:3];
  wire [      2:0] s7_slot = rec7[R_SLOT+:3];
  wire [      4:0] red_mu_mi = rec5[R_MI+:5];
  wire [      4:0] s8_mi = pipe_reg[8][R_MI+:5];
  wire [      4:0] red_p_mi = s7_red ? rec7[R_MI+:5] : s8_mi;
  wire             s11_done = rec11[R_VALID] && rec11[R_LAST] && rec11[R_REDUCE];
  wire [      2:0] s11_dst = rec11[R_DST+:3];
  wire             s12_done = rec12[R_VALID] && rec12[R_LAST] && rec12[R_REDUCE];
  wire [      2:0] s12_dst = rec12[R_DST+:3];
  wire [      2:0] s12_slot = rec12[R_SLOT+:3];
  wire [      4:0] s12_idx = rec12[R_IDX+:5];

  // Reduction constants, selected a stage ahead of their group copies
  reg  [  MUW-1:0] red_mu_reg;
  reg  [   MW-1:0] red_p_reg;

  always @(posedge clk) begin
    red_mu_reg <= mod_mu[red_mu_mi[MODW-1:0]*MUW+:MUW];
    red_p_reg  <= mod_p[red_p_mi[MODW-1:0]*MW+:MW];
  end

  // --------------------------------------------------------------------------
  // Working buffer of the y_i
  // --------------------------------------------------------------------------
  wire              y_write = s12_done && (s12_dst == DST_Y);
  wire              y_read = issue && (op_src == SRC_Y);
  wire [   XAW-1:0] y_wr_addr = {s12_idx[XAW-4:0], s12_slot};
  wire [   XAW-1:0] y_rd_addr = {op_idx[XAW-4:0], slot_idx_reg};
  wire [MROW_W-1:0] y_rd_data;
  wire [MROW_W-1:0] x_rd_data;
  wire [MROW_W-1:0] lane_out;

  bxm_ram_sp #(
      .WIDTH(MROW_W),
      .DEPTH(LMAX * SLOTS),
      .AW   (XAW)
  ) u_y_ram (
      .clk  (clk),
      .en   (y_write || y_read),
      .we   (y_write),
      .addr (y_write ? y_wr_addr : y_rd_addr),
      .wdata(lane_out),
      .rdata(y_rd_data)
  );

  // --------------------------------------------------------------------------
  // Slice group registers
  // --------------------------------------------------------------------------
  // Each group of slices takes every broadcast from its own copy of the
  // register, because one copy cannot reach slices several hundred um apart
  // in a cycle. All copies load the same value. The keep attribute stops
  // Yosys from merging them.
  localparam integer SLICE_GROUP = 4;
  localparam integer GROUPS = (MAC_LANES + SLICE_GROUP - 1) / SLICE_GROUP;

  wire [    GROUPS-1:0] group_src_x;
  wire [    GROUPS-1:0] group_src_y;
  wire [    GROUPS-1:0] group_src_r_pre;
  wire [    GROUPS-1:0] group_src_r;
  wire [  GROUPS*3-1:0] group_src_slot;
  wire [    GROUPS-1:0] group_src_buf;
  wire [ GROUPS*MW-1:0] group_b;
  wire [    GROUPS-1:0] group_mul_valid;
  wire [    GROUPS-1:0] group_acc_valid;
  wire [    GROUPS-1:0] group_acc_first;
  wire [    GROUPS-1:0] group_red_valid;
  wire [GROUPS*MUW-1:0] group_mu;
  wire [ GROUPS*MW-1:0] group_p;
  wire [    GROUPS-1:0] group_r_pre_write;
  wire [    GROUPS-1:0] group_r_write;
  wire [  GROUPS*3-1:0] group_sum_slot;
  wire [ GROUPS*MW-1:0] group_mask;
  wire [    GROUPS-1:0] group_z_write;
  wire [  GROUPS*3-1:0] group_z_slot;
  wire [    GROUPS-1:0] group_z_buf;
  wire [    GROUPS-1:0] group_rst;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg           src_x_reg;
      reg           src_y_reg;
      reg           src_r_pre_reg;
      reg           src_r_reg;
      reg [    2:0] src_slot_reg;
      reg           src_buf_reg;
      reg [ MW-1:0] b_reg;
      reg           mul_valid_reg;
      reg           acc_valid_reg;
      reg           acc_first_reg;
      reg           red_valid_reg;
      reg [MUW-1:0] mu_reg;
      reg [ MW-1:0] p_reg;
      reg           r_pre_write_reg;
      reg           r_write_reg;
      reg [    2:0] sum_slot_reg;
      reg [ MW-1:0] mask_reg;
      reg           z_write_reg;
      reg [    2:0] z_slot_reg;
      reg           z_buf_reg;
      reg           rst_reg;

      // Slice reset
      // The slices leave reset a cycle after the unit, which is idle in that
      // cycle and sends them no strobe.
      (* keep *)
      always @(posedge clk) begin
        rst_reg <= rst;
      end

      // Strobes
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          mul_valid_reg   <= 1'b0;
          acc_valid_reg   <= 1'b0;
          red_valid_reg   <= 1'b0;
          r_pre_write_reg <= 1'b0;
          r_write_reg     <= 1'b0;
          z_write_reg     <= 1'b0;
        end else begin
          mul_valid_reg   <= rec1[R_VALID];
          acc_valid_reg   <= rec5[R_VALID];
          red_valid_reg   <= s7_red;
          r_pre_write_reg <= s7_done && (s7_dst == DST_RPRE);
          r_write_reg     <= s7_done && (s7_dst == DST_R);
          z_write_reg     <= s11_done && (s11_dst == DST_Z);
        end
      end

      // Selects and data, each loaded a stage ahead of its use
      (* keep *)
      always @(posedge clk) begin
        src_x_reg     <= (op_src == SRC_X);
        src_y_reg     <= (op_src == SRC_Y);
        src_r_pre_reg <= (op_src == SRC_RPRE);
        src_r_reg     <= (op_src == SRC_R);
        src_slot_reg  <= slot_idx_reg;
        src_buf_reg   <= op_buf;
        b_reg         <= operand_b_reg;
        acc_first_reg <= rec5[R_FIRST];
        mu_reg        <= red_mu_reg;
        p_reg         <= red_p_reg;
        sum_slot_reg  <= s7_slot;
        mask_reg      <= ~({MW{1'b1}} << log_mt);
        z_slot_reg    <= rec11[R_SLOT+:3];
        z_buf_reg     <= rec11[R_BUF];
      end

      assign group_src_x[group]         = src_x_reg;
      assign group_src_y[group]         = src_y_reg;
      assign group_src_r_pre[group]     = src_r_pre_reg;
      assign group_src_r[group]         = src_r_reg;
      assign group_src_slot[group*3+:3] = src_slot_reg;
      assign group_src_buf[group]       = src_buf_reg;
      assign group_b[group*MW+:MW]      = b_reg;
      assign group_mul_valid[group]     = mul_valid_reg;
      assign group_acc_valid[group]     = acc_valid_reg;
      assign group_acc_first[group]     = acc_first_reg;
      assign group_red_valid[group]     = red_valid_reg;
      assign group_mu[group*MUW+:MUW]   = mu_reg;
      assign group_p[group*MW+:MW]      = p_reg;
      assign group_r_pre_write[group]   = r_pre_write_reg;
      assign group_r_write[group]       = r_write_reg;
      assign group_sum_slot[group*3+:3] = sum_slot_reg;
      assign group_mask[group*MW+:MW]   = mask_reg;
      assign group_z_write[group]       = z_write_reg;
      assign group_z_slot[group*3+:3]   = z_slot_reg;
      assign group_z_buf[group]         = z_buf_reg;
      assign group_rst[group]           = rst_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < MAC_LANES; lane = lane + 1) begin : g_lane
      localparam integer LANE_GROUP = lane / SLICE_GROUP;

      bxm_bconv_slice #(
          .MW(MW)
      ) u_slice (
          .clk        (clk),
          .rst        (group_rst[LANE_GROUP]),
          .src_x      (group_src_x[LANE_GROUP]),
          .src_y      (group_src_y[LANE_GROUP]),
          .src_r_pre  (group_src_r_pre[LANE_GROUP]),
          .src_r      (group_src_r[LANE_GROUP]),
          .src_slot   (group_src_slot[LANE_GROUP*3+:3]),
          .src_buf    (group_src_buf[LANE_GROUP]),
          .x_data     (x_rd_data[lane*MW+:MW]),
          .y_data     (y_rd_data[lane*MW+:MW]),
          .operand_b  (group_b[LANE_GROUP*MW+:MW]),
          .mul_valid  (group_mul_valid[LANE_GROUP]),
          .acc_valid  (group_acc_valid[LANE_GROUP]),
          .acc_first  (group_acc_first[LANE_GROUP]),
          .red_valid  (group_red_valid[LANE_GROUP]),
          .red_mu     (group_mu[LANE_GROUP*MUW+:MUW]),
          .red_p      (group_p[LANE_GROUP*MW+:MW]),
          .r_pre_write(group_r_pre_write[LANE_GROUP]),
          .r_write    (group_r_write[LANE_GROUP]),
          .sum_slot   (group_sum_slot[LANE_GROUP*3+:3]),
          .mt_mask    (group_mask[LANE_GROUP*MW+:MW]),
          .z_write    (group_z_write[LANE_GROUP]),
          .z_slot     (group_z_slot[LANE_GROUP*3+:3]),
          .z_buf      (group_z_buf[LANE_GROUP]),
          .out_r      (lane_out[lane*MW+:MW])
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
      .XROWS    (LMAX),
      .XAW      (XAW)
  ) u_io (
      .clk        (clk),
      .rst        (rst),
      .start      (accept),
      .flush      (flushing),
      .job        (uop[`BXM_UOP_JOB]),
      .logn       (uop[`BXM_UOP_LOGN]),
      .rd_base_a  (uop[`BXM_UOP_SRC0]),
      .rd_count_a ({1'b0, uop_limbs}),
      .rd_base_b  (uop[`BXM_UOP_SRC0]),
      .rd_count_b (5'd0),
      .rd_index_b (5'd0),
      .wr_base    (uop[`BXM_UOP_DST]),
      .wr_count   ({1'b0, nb} + 5'd1),
      .x_full     (x_full),
      .x_release  (x_release),
      .x_rd_en    (issue && (op_src == SRC_X)),
      .x_rd_addr  ({op_idx[XAW-4:0], slot_idx_reg}),
      .x_rd_data  (x_rd_data),
      .out_reserve(issue && (op_dst == DST_OUT)),
      .out_room   (out_room),
      .out_valid  (s12_done && (s12_dst == DST_OUT) && running),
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

  assign quiet = io_idle && !pipe_busy && c_quiet;

  // Fields that this unit leaves unread. The reads start at acceptance, so
  // the control's run start and held job are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_W-1:46], uop[`BXM_UOP_MI], uop[`BXM_UOP_SRC1],
                     uop[`BXM_UOP_OP], uop_coefs, uop_batches[15:10],
                     s12_idx, red_p_mi, red_mu_mi, run_start, job};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
