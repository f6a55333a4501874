// ============================================================================
// bxm_auto.v : Galois automorphism X to X^g on one LP
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_auto_defs.vh"

module bxm_auto #(
    parameter LANES    = 64,
    parameter LOGN_MAX = 14,
    parameter MW       = 36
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
    input  wire [          63:0] c_rsp_data
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam integer LPW = `BXM_LP_W;
  localparam integer ROW_W = LANES * MW;
  localparam integer LOG_LANES = $clog2(LANES);

  // A stride group holds A = N / G coefficients, G = 128 (64 at N = 4,096)
  localparam integer LOG_A = (LOGN_MAX > 13) ? LOGN_MAX - 7 : 6;
  localparam integer A_MAX = 1 << LOG_A;
  localparam integer VW = LOG_A + 1;
  localparam integer GROUP_W = A_MAX * MW;
  localparam integer GROUP_ROWS = A_MAX / LANES;
  localparam integer ASM_ROWS = (GROUP_ROWS > 1) ? GROUP_ROWS - 1 : 1;
  localparam integer ASM_W = ASM_ROWS * ROW_W;
  localparam integer LOG_R = LOG_A - LOG_LANES;
  localparam integer RIG_W = 3;
  localparam integer DEST_W = 7;
  localparam integer BGW = LOGN_MAX + 1;
  localparam integer UPPER_V = A_MAX / 2;

  // The sign stage is cut by positions and the network by bits, so that one
  // layout block serves every slice of its kind
  localparam integer SIGN_SLICES = 2;
  localparam integer SIGN_POSITIONS = A_MAX / SIGN_SLICES;
  localparam integer NET_SLICES = 4;
  localparam integer NET_W = MW / NET_SLICES;

  // Groups between the first read and the last write, enough for the latency
  localparam integer OUT_DEPTH = 8;
  localparam integer RESV_W = $clog2(OUT_DEPTH) + 1;
  localparam [RESV_W-1:0] RESV_LIMIT = OUT_DEPTH[RESV_W-1:0];

  localparam integer HALF_ROWS = (GROUP_ROWS > 1) ? GROUP_ROWS / 2 : 1;
  localparam integer FULL_LAST_I = GROUP_ROWS - 1;
  localparam integer HALF_LAST_I = HALF_ROWS - 1;
  localparam [RIG_W-1:0] RIG_FULL_LAST = FULL_LAST_I[RIG_W-1:0];
  localparam [RIG_W-1:0] RIG_HALF_LAST = HALF_LAST_I[RIG_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CONST = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  localparam [11:0] MOD_BASE = `BXM_SLOT_MOD_BASE;
  localparam [11:0] MREC_P = `BXM_MREC_P;

  // ==========================================================================
  // Micro-op registers
  // ==========================================================================
  reg  [           1:0] state_reg;
  reg                   job_reg;
  reg  [       LPW-1:0] src_reg;
  reg  [       LPW-1:0] dst_reg;
  reg  [           1:0] logn_reg;
  reg  [           2:0] slot_reg;
  reg  [           4:0] mi_reg;
  reg  [       BGW-1:0] g_reg;
  reg  [       BGW-1:0] mask_reg;
  reg                   is_4k_reg;
  reg                   full_reg;
  reg  [           9:0] rows_last_reg;
  reg  [     RIG_W-1:0] rig_last_reg;
  reg  [        MW-1:0] p_reg;
  reg                   c_sent_reg;
  reg                   c_recv_reg;
  reg  [  A_MAX*VW-1:0] gl_reg;

  // Walks
  reg  [           9:0] rd_row_reg;
  reg  [     RIG_W-1:0] rd_rig_reg;
  reg                   rd_finished_reg;
  reg  [           4:0] rd_inflight_reg;
  reg  [     RIG_W-1:0] ret_rig_reg;
  reg  [       BGW-1:0] bg_reg;
  reg  [     RIG_W-1:0] wr_rig_reg;
  reg                   head_issued_reg;
  reg  [           9:0] wr_count_reg;
  reg  [    RESV_W-1:0] resv_reg;

  // Request slot
  reg                   slot_valid_reg;
  reg                   slot_write_reg;
  reg  [           9:0] slot_row_reg;
  reg  [     RIG_W-1:0] slot_sel_reg;

  // Group pipeline
  reg  [     ASM_W-1:0] asm_reg;
  reg  [   GROUP_W-1:0] group_reg;
  reg  [     A_MAX-1:0] wraps_reg;
  reg                   s1_valid_reg;
  reg  [    DEST_W-1:0] s1_dest_reg;
  reg  [UPPER_V*VW-1:0] s1_v_reg;
  reg                   s2_valid_reg;
  reg  [    DEST_W-1:0] s2_dest_reg;
  reg  [UPPER_V*VW-1:0] s2_v_reg;
  reg                   s3_valid_reg;
  reg  [    DEST_W-1:0] s3_dest_reg;

  reg                   done_reg;
  reg                   ack_reg;
  reg                   other_ack_reg;

  // ==========================================================================
  // Accept and constant load
  // ==========================================================================
  wire [           1:0] uop_logn = uop[`BXM_UOP_LOGN];
  wire [          31:0] uop_aux = uop[`BXM_UOP_AUX];
  wire                  uop_4k = (uop_logn == `BXM_LOGN_4K);
  wire                  uop_full = (LOG_A == 6) || (uop_logn == `BXM_LOGN_16K);
  wire [          15:0] uop_rows = 16'd4096 << uop_logn;
  wire [          15:0] uop_rows_last = (uop_rows >> LOG_LANES) - 16'd1;
  wire [          15:0] uop_mask = (16'd8192 << uop_logn) - 16'd1;

  wire                  busy = (state_reg != ST_IDLE);
  wire                  kill_hit = kill_valid && busy && (kill_job == job_reg);
  wire                  accept = uop_valid && uop_ready;
  wire                  running = (state_reg == ST_RUN);
  wire                  flushing = (state_reg == ST_FLUSH);

  assign uop_ready   = !rst && (state_reg == ST_IDLE) && !kill_valid;
  assign c_req_valid = (state_reg == ST_CONST) && !c_sent_reg;
  assign c_req_addr  = {slot_reg, MOD_BASE + {2'b00, mi_reg, 5'd0} + MREC_P};

  always @(posedge clk) begin
    if (accept) begin
      job_reg       <= uop[`BXM_UOP_JOB];
      src_reg       <= uop[`BXM_UOP_SRC0];
      dst_reg       <= uop[`BXM_UOP_DST];
      logn_reg      <= uop_logn;
      slot_reg      <= uop[`BXM_UOP_SLOT];
      mi_reg        <= uop[`BXM_UOP_MI];
      g_reg         <= uop_aux[BGW-1:0];
      mask_reg      <= uop_mask[BGW-1:0];
      is_4k_reg     <= uop_4k;
      full_reg      <= uop_full;
      rows_last_reg <= uop_rows_last[9:0];
      rig_last_reg  <= uop_full ? RIG_FULL_LAST : RIG_HALF_LAST;
    end
    if (c_rsp_valid) begin
      p_reg <= c_rsp_data[MW-1:0];
    end
  end

  // g L for every source index, mod 2^VW, formed once per micro-op
  integer source;
  always @(posedge clk) begin
    if (state_reg == ST_CONST) begin
      for (source = 0; source < A_MAX; source = source + 1) begin
        gl_reg[source*VW+:VW] <= g_reg[VW-1:0] * source[VW-1:0];
      end
    end
  end

  // ==========================================================================
  // Scratchpad requests, writes first
  // ==========================================================================
  wire fifo_valid;
  wire [GROUP_W+DEST_W-1:0] fifo_data;
  wire [DEST_W-1:0] head_dest = fifo_data[GROUP_W+:DEST_W];

  wire slot_free = !slot_valid_reg || req_ready;
  wire write_avail = running && fifo_valid && !head_issued_reg;
  wire               read_avail = running && !rd_finished_reg &&
                                  ((rd_rig_reg != {RIG_W{1'b0}}) || (resv_reg != RESV_LIMIT));
  wire load_write = slot_free && write_avail;
  wire load_read = slot_free && !write_avail && read_avail;

  wire [9:0] dest_row_full = ({3'd0, head_dest} << LOG_R) | {7'd0, wr_rig_reg};
  wire [9:0] dest_row_half = ({3'd0, head_dest} << (LOG_R - 1)) | {7'd0, wr_rig_reg};

  wire read_grant = slot_valid_reg && !slot_write_reg && req_ready;
  wire write_grant = slot_valid_reg && slot_write_reg && req_ready;
  wire head_done = write_grant && (slot_sel_reg == rig_last_reg);
  wire last_write = write_grant && (wr_count_reg == rows_last_reg);

  assign req_valid = slot_valid_reg;
  assign req_write = slot_write_reg;
  assign req_mode  = `BXM_SPAD_STRIDE;
  assign req_job   = job_reg;
  assign req_lp    = slot_write_reg ? dst_reg : src_reg;
  assign req_row   = slot_row_reg;
  assign req_logn  = logn_reg;
  assign req_wdata = fifo_data[slot_sel_reg*ROW_W+:ROW_W];

  // ==========================================================================
  // Group assembly
  // ==========================================================================
  // The last row of a full group is never held, because the group leaves on
  // its arrival. In a half group the rows above the last one carry stale data
  // that the network keeps in the upper half and no write reads.
  wire [GROUP_W-1:0] merged;
  wire               group_in = rd_valid && running && (ret_rig_reg == rig_last_reg);

  genvar row;
  generate
    for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_merge
      if (row < GROUP_ROWS - 1) begin : g_held
        assign merged[row*ROW_W+:ROW_W] = (ret_rig_reg == row) ? rd_data : asm_reg[row*ROW_W+:ROW_W];
      end else begin : g_last
        assign merged[row*ROW_W+:ROW_W] = rd_data;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_valid) begin
      asm_reg <= merged[ASM_W-1:0];
    end
  end

  // Image group and offset of the group in flight
  wire [       BGW-1:0] bg_masked = bg_reg & mask_reg;
  wire [       BGW-1:0] offset_wide = is_4k_reg ? (bg_masked >> 6) : (bg_masked >> 7);
  wire [        VW-1:0] offset = offset_wide[VW-1:0];
  wire [    DEST_W-1:0] dest = is_4k_reg ? {1'b0, bg_masked[5:0]} : bg_masked[6:0];

  // ==========================================================================
  // Sign and butterfly network
  // ==========================================================================
  // The group and its wrap flags are registered here, the signed group in
  // the sign slices and the permuted group in the network slices, so no
  // block pin has logic on both sides. The image indices and destinations of
  // each stage stay here.
  wire [   GROUP_W-1:0] negated;
  wire [   GROUP_W-1:0] permuted;
  wire [UPPER_V*VW-1:0] image_v;
  wire [     A_MAX-1:0] wraps;

  genvar position;
  generate
    for (position = 0; position < A_MAX; position = position + 1) begin : g_wrap
      wire [VW-1:0] v = gl_reg[position*VW+:VW] + offset;
      assign wraps[position] = full_reg ? v[LOG_A] : v[LOG_A-1];
      if (position < UPPER_V) begin : g_upper
        assign image_v[position*VW+:VW] = v;
      end
    end
  endgenerate

  genvar slice;
  generate
    for (slice = 0; slice < SIGN_SLICES; slice = slice + 1) begin : g_sign
      localparam integer BASE = slice * SIGN_POSITIONS;

      bxm_auto_sign #(
          .POSITIONS(SIGN_POSITIONS),
          .MW       (MW)
      ) u_sign (
          .clk     (clk),
          .load    (s1_valid_reg),
          .in_data (group_reg[BASE*MW+:SIGN_POSITIONS*MW]),
          .wraps   (wraps_reg[BASE+:SIGN_POSITIONS]),
          .p       (p_reg),
          .out_data(negated[BASE*MW+:SIGN_POSITIONS*MW])
      );
    end
  endgenerate

  // Each network slice carries bits [slice*NET_W, (slice+1)*NET_W) of every
  // position, so the swaps are the same in all of them
  generate
    for (slice = 0; slice < NET_SLICES; slice = slice + 1) begin : g_net
      wire [A_MAX*NET_W-1:0] slice_in;
      wire [A_MAX*NET_W-1:0] slice_out;

      for (position = 0; position < A_MAX; position = position + 1) begin : g_bits
        assign slice_in[position*NET_W+:NET_W] = negated[position*MW+slice*NET_W+:NET_W];
        assign permuted[position*MW+slice*NET_W+:NET_W] = slice_out[position*NET_W+:NET_W];
      end

      bxm_auto_net #(
          .LOG_A(LOG_A),
          .WIDTH(NET_W)
      ) u_net (
          .clk     (clk),
          .full    (full_reg),
          .load    (s2_valid_reg),
          .in_data (slice_in),
          .in_v    (s2_v_reg),
          .out_data(slice_out)
      );
    end
  endgenerate

  // Pipeline registers
  always @(posedge clk) begin
    if (group_in) begin
      group_reg   <= merged;
      wraps_reg   <= wraps;
      s1_dest_reg <= dest;
      s1_v_reg    <= image_v;
    end
    if (s1_valid_reg) begin
      s2_dest_reg <= s1_dest_reg;
      s2_v_reg    <= s1_v_reg;
    end
    if (s2_valid_reg) begin
      s3_dest_reg <= s2_dest_reg;
    end
  end

  // ==========================================================================
  // Image groups waiting for their writes
  // ==========================================================================
  wire              fifo_in_ready;
  wire [RESV_W-1:0] fifo_count;

  bxm_fifo_ram #(
      .WIDTH(GROUP_W + DEST_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst      (rst || flushing),
      .in_valid (s3_valid_reg && running),
      .in_ready (fifo_in_ready),
      .in_data  ({s3_dest_reg, permuted}),
      .out_valid(fifo_valid),
      .out_ready(head_done),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Control state
  // ==========================================================================
  wire quiet = (rd_inflight_reg == 5'd0) && !slot_valid_reg && (c_sent_reg == c_recv_reg);

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      c_sent_reg      <= 1'b0;
      c_recv_reg      <= 1'b0;
      rd_row_reg      <= 10'd0;
      rd_rig_reg      <= {RIG_W{1'b0}};
      rd_finished_reg <= 1'b0;
      rd_inflight_reg <= 5'd0;
      ret_rig_reg     <= {RIG_W{1'b0}};
      bg_reg          <= {BGW{1'b0}};
      wr_rig_reg      <= {RIG_W{1'b0}};
      head_issued_reg <= 1'b0;
      wr_count_reg    <= 10'd0;
      resv_reg        <= {RESV_W{1'b0}};
      slot_valid_reg  <= 1'b0;
      slot_write_reg  <= 1'b0;
      slot_row_reg    <= 10'd0;
      slot_sel_reg    <= {RIG_W{1'b0}};
      s1_valid_reg    <= 1'b0;
      s2_valid_reg    <= 1'b0;
      s3_valid_reg    <= 1'b0;
      done_reg        <= 1'b0;
      ack_reg         <= 1'b0;
      other_ack_reg   <= 1'b0;
    end else begin
      done_reg <= last_write && running && !kill_hit;

      // A kill of the job held here is answered once quiet, any other one a
      // cycle later, so two answers never share a pulse
      ack_reg  <= (flushing && quiet) || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!(flushing && quiet)) begin
        other_ack_reg <= 1'b0;
      end

      if (c_req_valid && c_req_ready) c_sent_reg <= 1'b1;
      if (c_rsp_valid) c_recv_reg <= 1'b1;
      rd_inflight_reg <= rd_inflight_reg + {4'd0, read_grant} - {4'd0, rd_valid};

      // Request slot
      if (slot_free) begin
        slot_valid_reg <= load_write || load_read;
      end
      if (load_write) begin
        slot_write_reg <= 1'b1;
        slot_row_reg   <= full_reg ? dest_row_full : dest_row_half;
        slot_sel_reg   <= wr_rig_reg;
        if (wr_rig_reg == rig_last_reg) begin
          wr_rig_reg      <= {RIG_W{1'b0}};
          head_issued_reg <= 1'b1;
        end else begin
          wr_rig_reg <= wr_rig_reg + 1'b1;
        end
      end else if (load_read) begin
        slot_write_reg <= 1'b0;
        slot_row_reg   <= rd_row_reg;
        rd_row_reg     <= rd_row_reg + 10'd1;
        rd_rig_reg     <= (rd_rig_reg == rig_last_reg) ? {RIG_W{1'b0}} : rd_rig_reg + 1'b1;
        if (rd_row_reg == rows_last_reg) rd_finished_reg <= 1'b1;
      end

      // Group reservations
      resv_reg <= resv_reg + {{(RESV_W - 1) {1'b0}}, load_read && (rd_rig_reg == {RIG_W{1'b0}})}
                           - {{(RESV_W - 1) {1'b0}}, head_done && running};
      if (head_done) head_issued_reg <= 1'b0;
      if (write_grant) wr_count_reg <= wr_count_reg + 10'd1;

      // Returned rows and group launch
      if (rd_valid && running) begin
        ret_rig_reg <= (ret_rig_reg == rig_last_reg) ? {RIG_W{1'b0}} : ret_rig_reg + 1'b1;
      end
      if (group_in) bg_reg <= (bg_reg + g_reg) & mask_reg;
      s1_valid_reg <= group_in;
      s2_valid_reg <= s1_valid_reg && running;
      s3_valid_reg <= s2_valid_reg && running;

      // Micro-op state
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg       <= ST_CONST;
            c_sent_reg      <= 1'b0;
            c_recv_reg      <= 1'b0;
            rd_row_reg      <= 10'd0;
            rd_rig_reg      <= {RIG_W{1'b0}};
            rd_finished_reg <= 1'b0;
            ret_rig_reg     <= {RIG_W{1'b0}};
            bg_reg          <= {BGW{1'b0}};
            wr_rig_reg      <= {RIG_W{1'b0}};
            head_issued_reg <= 1'b0;
            wr_count_reg    <= 10'd0;
            resv_reg        <= {RESV_W{1'b0}};
          end
        end
        ST_CONST: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (c_recv_reg) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (last_write) begin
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

  // Fields and flags that this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_OP], uop[`BXM_UOP_SRC1], uop[`BXM_UOP_LIMBS], uop[`BXM_UOP_IDX],
                     uop[`BXM_UOP_COUNT], uop[`BXM_UOP_FLAGS], uop_aux[31:BGW], c_rsp_data[63:MW],
                     uop_rows, uop_rows_last[15:10], uop_mask[15:BGW], offset_wide[BGW-1:VW], fifo_in_ready,
                     fifo_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
