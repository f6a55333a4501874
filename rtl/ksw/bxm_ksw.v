// ============================================================================
// bxm_ksw.v : key-switch control, key streaming and mod-down
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"
`include "bxm_ksw_defs.vh"

module bxm_ksw #(
    parameter LANES  = 64,
    parameter AXI_DW = 512,
    parameter LMAX   = 8,
    parameter MW     = 36
) (
    input  wire                  clk,
    input  wire                  rst,
    // Micro-ops
    input  wire                  uop_valid,
    output wire                  uop_ready,
    input  wire [`BXM_UOP_W-1:0] uop,
    output wire                  uop_done,
    input  wire                  kill_valid,
    input  wire                  kill_job,
    output wire                  kill_ack,
    // Scratchpad
    output wire                  req_valid,
    input  wire                  req_ready,
    output wire                  req_write,
    output wire                  req_mode,
    output wire                  req_job,
    output wire [ `BXM_LP_W-1:0] req_lp,
    output wire [           9:0] req_row,
    output wire [           1:0] req_logn,
    output wire [  LANES*MW-1:0] req_wdata,
    input  wire                  rd_valid,
    input  wire [  LANES*MW-1:0] rd_data,
    // Slot constants
    output wire                  c_req_valid,
    input  wire                  c_req_ready,
    output wire [          14:0] c_req_addr,
    input  wire                  c_rsp_valid,
    input  wire [          63:0] c_rsp_data,
    // Key-row requests to bxm_dma
    output wire                  ks_req_valid,
    input  wire                  ks_req_ready,
    output wire                  ks_req_job,
    output wire [          39:0] ks_req_addr,
    output wire [          23:0] ks_req_bytes,
    output wire [          31:0] ks_req_after,
    output wire                  ks_req_first,
    output wire [ `BXM_MI_W-1:0] ks_req_mi,
    // Key data from bxm_dma
    input  wire                  ks_valid,
    output wire                  ks_ready,
    input  wire [    AXI_DW-1:0] ks_data,
    input  wire                  ks_last,
    // Key rows to bxm_mmul
    output wire                  key_valid,
    input  wire                  key_ready,
    output wire [    AXI_DW-1:0] key_data
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam integer LPW = `BXM_LP_W;
  localparam integer ROW_W = LANES * MW;
  localparam integer LOG_LANES = $clog2(LANES);

  // Fire to lane result, and fire to the joined row at the ring output. The
  // lanes take their inputs from registers one cycle after the fire and
  // register them again in their own input stage. The joined term passes
  // that stage along with the rest, so it is due at the lane pin 12 cycles
  // after the fire, one after the ring output.
  localparam integer LANE_LAT = 14;
  localparam integer JOIN_LAT = 11;
  localparam integer GROUP_LANES = 4;
  localparam integer GROUPS = LANES / GROUP_LANES;
  localparam integer MUW = MW + 5;
  localparam integer JOIN_DEPTH = 16;
  localparam integer JAW = $clog2(JOIN_DEPTH);
  localparam integer JOIN_BACK_I = JOIN_LAT - 1;
  localparam [JAW-1:0] JOIN_BACK = JOIN_BACK_I[JAW-1:0];
  localparam integer WRITE_DEPTH = 12;
  localparam integer WCW = $clog2(WRITE_DEPTH) + 1;
  localparam [WCW-1:0] WRITE_LIMIT = WRITE_DEPTH[WCW-1:0];
  localparam [2:0] CONST_WORDS = 3'd5;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CONST = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  // Slot word addresses
  localparam [11:0] MOD_BASE = `BXM_SLOT_MOD_BASE;
  localparam [11:0] LVL_BASE = `BXM_SLOT_LVL_BASE;
  localparam [11:0] LVL_STRIDE = `BXM_SLOT_LVL_STRIDE;
  localparam [11:0] MREC_P = `BXM_MREC_P;
  localparam [11:0] MREC_MU = `BXM_MREC_MU;
  localparam [11:0] P_INV = `BXM_LREC_P_INV;
  localparam [11:0] P_MOD_Q = `BXM_LREC_P_MOD_Q;
  localparam [11:0] DROP_INV = `BXM_LREC_DROP_INV;
  localparam [11:0] DROP_MOD_Q = `BXM_LREC_DROP_MOD_Q;

  // ==========================================================================
  // Micro-op registers
  // ==========================================================================
  reg  [         1:0] state_reg;
  reg                 job_reg;
  reg                 stream_reg;
  reg                 join_reg;
  reg  [     LPW-1:0] src0_reg;
  reg  [     LPW-1:0] top_lp_reg;
  reg  [     LPW-1:0] join_lp_reg;
  reg  [     LPW-1:0] dst_reg;
  reg  [         1:0] logn_reg;
  reg  [         2:0] slot_reg;
  reg  [         9:0] rows_last_reg;

  // Constants and their slot words
  reg  [        11:0] q_word_reg;
  reg  [        11:0] mu_word_reg;
  reg  [        11:0] top_word_reg;
  reg  [        11:0] inv_word_reg;
  reg  [        11:0] fix_word_reg;

  reg  [      MW-1:0] q_reg;
  reg  [      MW+4:0] mu_reg;
  reg  [      MW-1:0] top_half_reg;
  reg  [      MW-1:0] inv_reg;
  reg  [      MW-1:0] fix_reg;
  reg  [         2:0] c_sent_reg;
  reg  [         2:0] c_recv_reg;

  // Walks
  reg  [         9:0] rd_row_reg;
  reg  [         1:0] rd_index_reg;
  reg                 rd_finished_reg;
  reg  [         4:0] rd_inflight_reg;
  reg  [         1:0] ret_index_reg;
  reg  [         9:0] wr_row_reg;
  reg  [         9:0] wr_issue_reg;
  reg  [     WCW-1:0] resv_reg;
  reg  [LANE_LAT-1:0] lane_busy_reg;

  // Request slot
  reg                 slot_valid_reg;
  reg                 slot_write_reg;
  reg  [     LPW-1:0] slot_lp_reg;
  reg  [         9:0] slot_row_reg;

  // Staged rows
  reg  [   ROW_W-1:0] stage_a_reg;
  reg  [   ROW_W-1:0] stage_top_reg;

  reg                 done_reg;
  reg                 ack_reg;
  reg                 other_ack_reg;

  // ==========================================================================
  // Accept
  // ==========================================================================
  wire [         3:0] uop_op = uop[`BXM_UOP_OP];
  wire [         3:0] uop_limbs = uop[`BXM_UOP_LIMBS];
  wire [         3:0] uop_idx = uop[`BXM_UOP_IDX];
  wire [         1:0] uop_logn = uop[`BXM_UOP_LOGN];
  wire [        31:0] uop_aux = uop[`BXM_UOP_AUX];
  wire [         4:0] uop_flags = uop[`BXM_UOP_FLAGS];
  wire                uop_stream = (uop_op == `BXM_KSW_KSTREAM);
  wire                uop_drop = (uop_op == `BXM_KSW_MODDROP);
  wire                uop_join = (uop_op == `BXM_KSW_MODDOWN_ADD);
  wire [        11:0] lvl_index = {8'd0, uop_limbs - 4'd1};
  wire [        11:0] lvl_word = LVL_BASE + lvl_index * LVL_STRIDE + {8'd0, uop_idx};
  wire [        11:0] mod_word = MOD_BASE + {2'b00, uop[`BXM_UOP_MI], 5'd0};
  wire [         4:0] top_mi = uop_drop ? {1'b0, uop_limbs - 4'd1} : `BXM_MI_P;
  wire [        11:0] top_word = MOD_BASE + {2'b00, top_mi, 5'd0} + MREC_P;
  wire [        15:0] rows_total = 16'd4096 << uop_logn;
  wire [        15:0] rows_last = (rows_total >> LOG_LANES) - 16'd1;
  wire [        39:0] key_address = {uop_flags[`BXM_KSW_KEY_HI], uop_aux[`BXM_KSW_KEY_LO], 6'd0};

  wire                busy = (state_reg != ST_IDLE);
  wire                kill_hit = kill_valid && busy && (kill_job == job_reg);
  wire                accept = uop_valid && uop_ready;
  wire                running = (state_reg == ST_RUN) && !stream_reg;
  wire                flushing = (state_reg == ST_FLUSH);
  wire                stream_done;
  wire                stream_idle;

  assign uop_ready = !rst && (state_reg == ST_IDLE) && !kill_valid;

  always @(posedge clk) begin
    if (accept) begin
      job_reg       <= uop[`BXM_UOP_JOB];
      stream_reg    <= uop_stream;
      join_reg      <= uop_join;
      src0_reg      <= uop[`BXM_UOP_SRC0];
      top_lp_reg    <= uop_drop ? uop[`BXM_UOP_SRC1] : uop_aux[`BXM_KSW_AUX_PLP];
      join_lp_reg   <= uop[`BXM_UOP_SRC1];
      dst_reg       <= uop[`BXM_UOP_DST];
      logn_reg      <= uop_logn;
      slot_reg      <= uop[`BXM_UOP_SLOT];
      rows_last_reg <= rows_last[9:0];
      q_word_reg    <= mod_word + MREC_P;
      mu_word_reg   <= mod_word + MREC_MU;
      top_word_reg  <= top_word;
      inv_word_reg  <= lvl_word + (uop_drop ? DROP_INV : P_INV);
      fix_word_reg  <= lvl_word + (uop_drop ? DROP_MOD_Q : P_MOD_Q);
    end
  end

  // ==========================================================================
  // Constants
  // ==========================================================================
  assign c_req_valid = (state_reg == ST_CONST) && !stream_reg && (c_sent_reg != CONST_WORDS);
  reg [11:0] c_word;
  always @(*) begin
    case (c_sent_reg)
      3'd0:    c_word = q_word_reg;
      3'd1:    c_word = mu_word_reg;
      3'd2:    c_word = top_word_reg;
      3'd3:    c_word = inv_word_reg;
      default: c_word = fix_word_reg;
    endcase
  end

  assign c_req_addr = {slot_reg, c_word};

  always @(posedge clk) begin
    if (c_rsp_valid) begin
      case (c_recv_reg)
        3'd0:    q_reg <= c_rsp_data[MW-1:0];
        3'd1:    mu_reg <= c_rsp_data[MW+4:0];
        3'd2:    top_half_reg <= c_rsp_data[MW:1];
        3'd3:    inv_reg <= c_rsp_data[MW-1:0];
        default: fix_reg <= c_rsp_data[MW-1:0];
      endcase
    end
  end

  // ==========================================================================
  // Key stream
  // ==========================================================================
  bxm_ksw_stream #(
      .LANES (LANES),
      .AXI_DW(AXI_DW),
      .LMAX  (LMAX),
      .MW    (MW)
  ) u_stream (
      .clk         (clk),
      .rst         (rst),
      .start       (accept && uop_stream),
      .start_job   (uop[`BXM_UOP_JOB]),
      .start_key   (key_address),
      .start_target(uop_idx),
      .start_limbs (uop_limbs),
      .start_logn  (uop_logn),
      .flush       (kill_hit),
      .done        (stream_done),
      .idle        (stream_idle),
      .ks_req_valid(ks_req_valid),
      .ks_req_ready(ks_req_ready),
      .ks_req_job  (ks_req_job),
      .ks_req_addr (ks_req_addr),
      .ks_req_bytes(ks_req_bytes),
      .ks_req_after(ks_req_after),
      .ks_req_first(ks_req_first),
      .ks_req_mi   (ks_req_mi),
      .ks_valid    (ks_valid),
      .ks_ready    (ks_ready),
      .ks_data     (ks_data),
      .key_valid   (key_valid),
      .key_ready   (key_ready),
      .key_data    (key_data)
  );

  // ==========================================================================
  // Mod-down requests, writes first
  // ==========================================================================
  wire wq_valid;
  wire [ROW_W-1:0] wq_data;
  wire [WCW-1:0] wq_count;
  wire wq_in_ready;

  wire [1:0] source_last = join_reg ? 2'd2 : 2'd1;
  wire slot_free = !slot_valid_reg || req_ready;
  // A write being granted still holds the queue head, so the next one needs a second entry
  wire want_write = running && (wq_count > {{(WCW - 1) {1'b0}}, slot_valid_reg && slot_write_reg});
  wire             want_read = running && !rd_finished_reg &&
                               ((rd_index_reg != 2'd0) || (resv_reg != WRITE_LIMIT));
  wire load_write = slot_free && want_write;
  wire load_read = slot_free && !want_write && want_read;

  reg [LPW-1:0] read_lp;
  always @(*) begin
    case (rd_index_reg)
      2'd0:    read_lp = src0_reg;
      2'd1:    read_lp = top_lp_reg;
      default: read_lp = join_lp_reg;
    endcase
  end

  wire read_grant = slot_valid_reg && !slot_write_reg && req_ready;
  wire write_grant = slot_valid_reg && slot_write_reg && req_ready;
  wire last_write = write_grant && (wr_row_reg == rows_last_reg);

  assign req_valid = slot_valid_reg;
  assign req_write = slot_write_reg;
  assign req_mode  = `BXM_SPAD_ROW;
  assign req_job   = job_reg;
  assign req_lp    = slot_lp_reg;
  assign req_row   = slot_row_reg;
  assign req_logn  = logn_reg;
  assign req_wdata = wq_data;

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire             fire = rd_valid && running && (ret_index_reg == source_last);
  wire [LANES-1:0] lane_valid;
  wire [ROW_W-1:0] lane_result;

  // The top row is always staged, so the lanes read it from a register one
  // cycle after the fire
  always @(posedge clk) begin
    if (rd_valid && (ret_index_reg == 2'd0)) stage_a_reg <= rd_data;
    if (rd_valid && (ret_index_reg == 2'd1)) stage_top_reg <= rd_data;
  end

  // Joined row delay
  // The joined row waits JOIN_LAT cycles for the scaled difference in a RAM
  // ring rather than in lane flops. The ring pointer runs every cycle, so the
  // read address trails the write address by JOIN_LAT - 1 and never meets it.
  reg  [  JAW-1:0] join_ptr_reg;
  wire [ROW_W-1:0] join_row;

  always @(posedge clk) begin
    if (rst) begin
      join_ptr_reg <= {JAW{1'b0}};
    end else begin
      join_ptr_reg <= join_ptr_reg + 1'b1;
    end
  end

  bxm_ram_tp #(
      .WIDTH(ROW_W),
      .DEPTH(JOIN_DEPTH)
  ) u_join_delay (
      .clk    (clk),
      .wr_en  (fire && join_reg),
      .wr_addr(join_ptr_reg),
      .wr_data(rd_data),
      .rd_en  (lane_busy_reg[JOIN_LAT-2]),
      .rd_addr(join_ptr_reg - JOIN_BACK),
      .rd_data(join_row)
  );

  // --------------------------------------------------------------------------
  // Lane groups
  // --------------------------------------------------------------------------
  // Every lane pin is driven straight from a register. A value that all
  // lanes take is registered once per group of GROUP_LANES lanes, so that no
  // copy reaches across the spread of lane macros, and keep stops synthesis
  // from merging the equal copies. The constants are copied every cycle,
  // which is well ahead of the first fire of a micro-op.
  wire [   GROUPS-1:0] group_valid;
  wire [ GROUPS*MW-1:0] group_q;
  wire [GROUPS*MUW-1:0] group_mu;
  wire [ GROUPS*MW-1:0] group_inv;
  wire [ GROUPS*MW-1:0] group_fix;
  wire [ GROUPS*MW-1:0] group_top_half;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg           valid_reg;
      reg [ MW-1:0] q_copy_reg;
      reg [MUW-1:0] mu_copy_reg;
      reg [ MW-1:0] inv_copy_reg;
      reg [ MW-1:0] fix_copy_reg;
      reg [ MW-1:0] top_half_copy_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= fire;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        q_copy_reg        <= q_reg;
        mu_copy_reg       <= mu_reg;
        inv_copy_reg      <= inv_reg;
        fix_copy_reg      <= fix_reg;
        top_half_copy_reg <= top_half_reg;
      end

      assign group_valid[group]           = valid_reg;
      assign group_q[group*MW+:MW]        = q_copy_reg;
      assign group_mu[group*MUW+:MUW]     = mu_copy_reg;
      assign group_inv[group*MW+:MW]      = inv_copy_reg;
      assign group_fix[group*MW+:MW]      = fix_copy_reg;
      assign group_top_half[group*MW+:MW] = top_half_copy_reg;
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer GROUP = lane / GROUP_LANES;

      reg [MW-1:0] join_term_reg;

      // Joined term, zero outside a mod-down with add
      always @(posedge clk) begin
        join_term_reg <= join_reg ? join_row[lane*MW+:MW] : {MW{1'b0}};
      end

      bxm_ksw_lane #(
          .MW(MW)
      ) u_lane (
          .clk      (clk),
          .rst      (rst),
          .q        (group_q[GROUP*MW+:MW]),
          .mu       (group_mu[GROUP*MUW+:MUW]),
          .inv      (group_inv[GROUP*MW+:MW]),
          .fix      (group_fix[GROUP*MW+:MW]),
          .top_half (group_top_half[GROUP*MW+:MW]),
          .in_valid (group_valid[GROUP]),
          .in_a     (stage_a_reg[lane*MW+:MW]),
          .in_top   (stage_top_reg[lane*MW+:MW]),
          .join_term(join_term_reg),
          .out_valid(lane_valid[lane]),
          .out_r    (lane_result[lane*MW+:MW])
      );
    end
  endgenerate

  // Results are counted on the fire side, so no lane output feeds control
  // logic and each result row goes straight into the write queue.
  wire result_out = lane_busy_reg[LANE_LAT-1];

  bxm_fifo_ram #(
      .WIDTH(ROW_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk      (clk),
      .rst      (rst || flushing),
      .in_valid (result_out && running),
      .in_ready (wq_in_ready),
      .in_data  (lane_result),
      .out_valid(wq_valid),
      .out_ready(write_grant && running),
      .out_data (wq_data),
      .count    (wq_count)
  );

  // ==========================================================================
  // Control state
  // ==========================================================================
  wire quiet = (rd_inflight_reg == 5'd0) && !slot_valid_reg && (c_sent_reg == c_recv_reg) &&
               (lane_busy_reg == {LANE_LAT{1'b0}}) && stream_idle;

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      c_sent_reg      <= 3'd0;
      c_recv_reg      <= 3'd0;
      rd_row_reg      <= 10'd0;
      rd_index_reg    <= 2'd0;
      rd_finished_reg <= 1'b0;
      rd_inflight_reg <= 5'd0;
      ret_index_reg   <= 2'd0;
      wr_row_reg      <= 10'd0;
      wr_issue_reg    <= 10'd0;
      resv_reg        <= {WCW{1'b0}};
      lane_busy_reg   <= {LANE_LAT{1'b0}};
      slot_valid_reg  <= 1'b0;
      slot_write_reg  <= 1'b0;
      slot_lp_reg     <= {LPW{1'b0}};
      slot_row_reg    <= 10'd0;
      done_reg        <= 1'b0;
      ack_reg         <= 1'b0;
      other_ack_reg   <= 1'b0;
    end else begin
      done_reg <= ((last_write && running) || (stream_done && stream_reg)) && !kill_hit;

      // A kill of the job held here is answered once quiet, any other one a
      // cycle later, so two answers never share a pulse
      ack_reg  <= (flushing && quiet) || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!(flushing && quiet)) begin
        other_ack_reg <= 1'b0;
      end

      if (c_req_valid && c_req_ready) c_sent_reg <= c_sent_reg + 3'd1;
      if (c_rsp_valid) c_recv_reg <= c_recv_reg + 3'd1;
      rd_inflight_reg <= rd_inflight_reg + {4'd0, read_grant} - {4'd0, rd_valid};
      lane_busy_reg   <= {lane_busy_reg[LANE_LAT-2:0], fire};

      // Request slot
      if (slot_free) begin
        slot_valid_reg <= load_write || load_read;
      end
      if (load_write) begin
        slot_write_reg <= 1'b1;
        slot_lp_reg    <= dst_reg;
        slot_row_reg   <= wr_issue_reg;
        wr_issue_reg   <= wr_issue_reg + 10'd1;
      end else if (load_read) begin
        slot_write_reg <= 1'b0;
        slot_lp_reg    <= read_lp;
        slot_row_reg   <= rd_row_reg;
        if (rd_index_reg == source_last) begin
          rd_index_reg <= 2'd0;
          rd_row_reg   <= rd_row_reg + 10'd1;
          if (rd_row_reg == rows_last_reg) rd_finished_reg <= 1'b1;
        end else begin
          rd_index_reg <= rd_index_reg + 2'd1;
        end
      end

      // Row reservations cover the lanes and the write queue
      resv_reg <= resv_reg + {{(WCW - 1) {1'b0}}, load_read && (rd_index_reg == 2'd0)}
                           - {{(WCW - 1) {1'b0}}, write_grant && running};
      if (write_grant) wr_row_reg <= wr_row_reg + 10'd1;
      if (rd_valid) ret_index_reg <= (ret_index_reg == source_last) ? 2'd0 : ret_index_reg + 2'd1;

      // Micro-op state
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg       <= uop_stream ? ST_RUN : ST_CONST;
            c_sent_reg      <= 3'd0;
            c_recv_reg      <= 3'd0;
            rd_row_reg      <= 10'd0;
            rd_index_reg    <= 2'd0;
            rd_finished_reg <= 1'b0;
            ret_index_reg   <= 2'd0;
            wr_row_reg      <= 10'd0;
            wr_issue_reg    <= 10'd0;
            resv_reg        <= {WCW{1'b0}};
          end
        end
        ST_CONST: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (c_recv_reg == CONST_WORDS) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if ((last_write && running) || (stream_done && stream_reg)) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          if (quiet) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign uop_done = done_reg;
  assign kill_ack = ack_reg;

  // Fields and lanes that this unit leaves unread. The key stream ends are
  // counted by the stream itself, so ks_last only feeds the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_COUNT], uop_flags[4:2], c_rsp_data[63:MW+5], rows_total,
                     rows_last[15:10], lane_valid, wq_valid, wq_in_ready, ks_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
