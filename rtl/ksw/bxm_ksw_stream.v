// ============================================================================
// bxm_ksw_stream.v : key-row requests and reorder into bxm_mmul
// ============================================================================
`include "bxm_defs.vh"

module bxm_ksw_stream #(
    parameter LANES  = 64,
    parameter AXI_DW = 512,
    parameter LMAX   = 8,
    parameter MW     = 36
) (
    input  wire              clk,
    input  wire              rst,
    // Control
    input  wire              start,
    input  wire              start_job,
    input  wire [      39:0] start_key,
    input  wire [       3:0] start_target,
    input  wire [       3:0] start_limbs,
    input  wire [       1:0] start_logn,
    input  wire              flush,
    output wire              done,
    output wire              idle,
    // Key-row requests
    output wire              ks_req_valid,
    input  wire              ks_req_ready,
    output wire              ks_req_job,
    output wire [      39:0] ks_req_addr,
    output wire [      23:0] ks_req_bytes,
    output wire [      31:0] ks_req_after,
    output wire              ks_req_first,
    output wire [       4:0] ks_req_mi,
    // Key data from bxm_dma, in request order
    input  wire              ks_valid,
    output wire              ks_ready,
    input  wire [AXI_DW-1:0] ks_data,
    // Key rows to bxm_mmul, in term order
    output wire              key_valid,
    input  wire              key_ready,
    output wire [AXI_DW-1:0] key_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer COEF_PER_BEAT = AXI_DW / 64;
  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam integer KEY_BEATS = LANES / COEF_PER_BEAT;
  localparam integer LOG_KB = $clog2(KEY_BEATS);
  localparam integer STEP_BEATS = 16;
  localparam integer LOG_SB = 4;
  localparam integer LOG_SR = LOG_SB - LOG_KB;
  localparam integer SRW = (LOG_SR > 0) ? LOG_SR : 1;
  localparam integer KBW = (LOG_KB > 0) ? LOG_KB : 1;
  localparam integer STEP_BYTES = STEP_BEATS * BEAT_BYTES;
  localparam integer POLYS = 2 * LMAX;
  localparam integer PW = $clog2(POLYS);
  localparam integer DEPTH = POLYS * STEP_BEATS;
  localparam integer AW = $clog2(DEPTH);
  localparam integer BW = COEF_PER_BEAT * MW;
  localparam integer OUT_DEPTH = 4;

  // Steps per polynomial are N / (16 COEF_PER_BEAT)
  localparam integer LOG_STEP_COEFS = LOG_SB + $clog2(COEF_PER_BEAT);

  localparam [12:0] PAGE = 13'h1000;
  localparam [31:0] STEP_BYTES_32 = STEP_BYTES;
  localparam [12:0] STEP_BYTES_13 = STEP_BYTES_32[12:0];
  localparam [39:0] STEP_BYTES_40 = {8'd0, STEP_BYTES_32};
  localparam [3:0] OUT_LIMIT = OUT_DEPTH[3:0];
  localparam [PW-1:0] POLY_ONE = 1;
  localparam [3:0] BEAT_ONE = 1;
  localparam [3:0] BEAT_LAST = 4'd15;
  localparam integer ROW_LAST_I = (1 << LOG_SR) - 1;
  localparam integer KEY_BEAT_LAST_I = KEY_BEATS - 1;
  localparam [SRW-1:0] ROW_LAST = ROW_LAST_I[SRW-1:0];
  localparam [KBW-1:0] KEY_BEAT_LAST = KEY_BEAT_LAST_I[KBW-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETUP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  // ==========================================================================
  // Operation registers
  // ==========================================================================
  reg  [   1:0] state_reg;
  reg           job_reg;
  reg  [  39:0] key_reg;
  reg  [   7:0] jl_reg;
  reg  [   7:0] rest_reg;
  reg  [   4:0] shift_reg;
  reg  [PW-1:0] poly_last_reg;
  reg  [   9:0] step_last_reg;
  reg  [  39:0] poly_stride_reg;
  reg           first_reg;
  reg  [   4:0] mi_reg;

  wire [   4:0] start_shift = {3'd0, start_logn} + 5'd16;
  wire [   3:0] start_rest = start_limbs + 4'd1 - start_target;
  wire [  15:0] start_steps = (16'd4096 << start_logn) >> LOG_STEP_COEFS;
  wire [  15:0] start_steps_last = start_steps - 16'd1;
  wire [   4:0] start_polys = {start_limbs, 1'b0};

  always @(posedge clk) begin
    if (start) begin
      job_reg         <= start_job;
      key_reg         <= start_key;
      jl_reg          <= start_target * start_limbs;
      rest_reg        <= start_rest * start_limbs;
      shift_reg       <= start_shift;
      poly_last_reg   <= start_polys[PW-1:0] - POLY_ONE;
      step_last_reg   <= start_steps_last[9:0];
      poly_stride_reg <= 40'd32768 << start_logn;
      first_reg       <= (start_target == 4'd0);
      mi_reg          <= (start_target == 4'd0) ? `BXM_MI_P : {1'b0, start_target - 4'd1};
    end
  end

  // ==========================================================================
  // Request walk, target limb blocks of 2l polynomials, 16 beats each step
  // ==========================================================================
  reg  [   9:0] rq_step_reg;
  reg  [PW-1:0] rq_poly_reg;
  reg           rq_piece_reg;
  reg           rq_finished_reg;
  reg  [  39:0] step_addr_reg;
  reg  [  31:0] step_after_reg;
  reg  [  39:0] poly_addr_reg;
  reg  [  31:0] poly_after_reg;
  reg  [  39:0] piece_addr_reg;
  reg  [  23:0] piece_bytes_reg;
  reg  [  31:0] piece_after_reg;
  reg           first_sent_reg;

  reg           slot_valid_reg;
  reg  [  39:0] slot_addr_reg;
  reg  [  23:0] slot_bytes_reg;
  reg  [  31:0] slot_after_reg;
  reg           slot_first_reg;

  wire          running = (state_reg == ST_RUN);
  wire          slot_free = !slot_valid_reg || ks_req_ready;
  wire          load = running && !flush && slot_free && !rq_finished_reg;

  // The first piece ends at the 4 KiB page if the page ends inside the step
  wire [  12:0] page_room = PAGE - {1'b0, poly_addr_reg[11:0]};
  wire          split = (page_room < STEP_BYTES_13);
  wire [  23:0] first_bytes = split ? {11'd0, page_room} : {11'd0, STEP_BYTES_13};
  wire          poly_end = !rq_piece_reg ? !split : 1'b1;
  wire          step_end = poly_end && (rq_poly_reg == poly_last_reg);

  // Offsets of the target block, j l and (l + 1 - j) l polynomial pairs
  wire [  39:0] target_offset = ({32'd0, jl_reg} << shift_reg) | 40'd64;
  wire [  39:0] target_rest = {32'd0, rest_reg} << shift_reg;

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg  <= 1'b0;
      slot_first_reg  <= 1'b0;
      first_sent_reg  <= 1'b0;
      rq_step_reg     <= 10'd0;
      rq_poly_reg     <= {PW{1'b0}};
      rq_piece_reg    <= 1'b0;
      rq_finished_reg <= 1'b0;
    end else begin
      if (flush) begin
        slot_valid_reg <= 1'b0;
      end else if (slot_free) begin
        slot_valid_reg <= load;
      end

      if (state_reg == ST_SETUP) begin
        rq_step_reg     <= 10'd0;
        rq_poly_reg     <= {PW{1'b0}};
        rq_piece_reg    <= 1'b0;
        rq_finished_reg <= 1'b0;
        first_sent_reg  <= 1'b0;
        step_addr_reg   <= key_reg + target_offset;
        step_after_reg  <= target_rest[31:0];
        poly_addr_reg   <= key_reg + target_offset;
        poly_after_reg  <= target_rest[31:0];
      end else if (load) begin
        slot_first_reg <= first_reg && !first_sent_reg;
        first_sent_reg <= 1'b1;
        if (!rq_piece_reg) begin
          slot_addr_reg  <= poly_addr_reg;
          slot_bytes_reg <= first_bytes;
          slot_after_reg <= poly_after_reg - {8'd0, first_bytes};
          if (split) begin
            rq_piece_reg    <= 1'b1;
            piece_addr_reg  <= poly_addr_reg + {27'd0, page_room};
            piece_bytes_reg <= {11'd0, STEP_BYTES_13 - page_room};
            piece_after_reg <= poly_after_reg - STEP_BYTES_32;
          end
        end else begin
          slot_addr_reg  <= piece_addr_reg;
          slot_bytes_reg <= piece_bytes_reg;
          slot_after_reg <= piece_after_reg;
          rq_piece_reg   <= 1'b0;
        end

        if (step_end) begin
          rq_poly_reg    <= {PW{1'b0}};
          rq_step_reg    <= rq_step_reg + 10'd1;
          step_addr_reg  <= step_addr_reg + STEP_BYTES_40;
          step_after_reg <= step_after_reg - STEP_BYTES_32;
          poly_addr_reg  <= step_addr_reg + STEP_BYTES_40;
          poly_after_reg <= step_after_reg - STEP_BYTES_32;
          if (rq_step_reg == step_last_reg) rq_finished_reg <= 1'b1;
        end else if (poly_end) begin
          rq_poly_reg    <= rq_poly_reg + POLY_ONE;
          poly_addr_reg  <= poly_addr_reg + poly_stride_reg;
          poly_after_reg <= poly_after_reg - poly_stride_reg[31:0];
        end
      end
    end
  end

  // A kill withdraws a waiting request at once
  assign ks_req_valid = slot_valid_reg && !flush;
  assign ks_req_job   = job_reg;
  assign ks_req_addr  = slot_addr_reg;
  assign ks_req_bytes = slot_bytes_reg;
  assign ks_req_after = slot_after_reg;
  assign ks_req_first = slot_first_reg;
  assign ks_req_mi    = mi_reg;

  // ==========================================================================
  // Reorder buffer, one half fills with a step while the other drains
  // ==========================================================================
  reg  [    1:0] half_full_reg;
  reg            fill_half_reg;
  reg  [ PW-1:0] fill_poly_reg;
  reg  [    3:0] fill_beat_reg;
  reg            drain_half_reg;
  reg  [ PW-1:0] drain_poly_reg;
  reg  [SRW-1:0] drain_row_reg;
  reg  [KBW-1:0] drain_beat_reg;
  reg  [    9:0] drain_step_reg;
  reg            drain_finished_reg;
  reg            rd_pending_reg;
  reg            rd_half_reg;

  wire           out_in_ready;
  wire           out_valid;
  wire [ BW-1:0] out_data;
  wire [    2:0] out_count;

  // Fill
  wire [ BW-1:0] beat_packed;
  genvar coef;
  generate
    for (coef = 0; coef < COEF_PER_BEAT; coef = coef + 1) begin : g_pack
      assign beat_packed[coef*MW+:MW] = ks_data[coef*64+:MW];
    end
  endgenerate

  assign ks_ready = running && !flush && !half_full_reg[fill_half_reg];
  wire fill = ks_valid && ks_ready;
  wire fill_end = fill && (fill_beat_reg == BEAT_LAST) && (fill_poly_reg == poly_last_reg);
  wire [AW-1:0] fill_addr = {fill_poly_reg, fill_beat_reg};

  // Drain in term order: row, digit, component, beat
  wire drain_room = ({1'b0, out_count} + {3'd0, rd_pending_reg}) < OUT_LIMIT;
  wire drain = running && !flush && half_full_reg[drain_half_reg] && drain_room;
  wire drain_row_end = (drain_beat_reg == KEY_BEAT_LAST) && (drain_poly_reg == poly_last_reg);
  wire drain_end = drain_row_end && (drain_row_reg == ROW_LAST);
  wire [AW-1:0] drain_addr;

  generate
    if (LOG_SR > 0 && LOG_KB > 0) begin : g_addr_both
      assign drain_addr = {drain_poly_reg, drain_row_reg, drain_beat_reg};
    end else if (LOG_SR > 0) begin : g_addr_rows
      assign drain_addr = {drain_poly_reg, drain_row_reg};
    end else begin : g_addr_beats
      assign drain_addr = {drain_poly_reg, drain_beat_reg};
    end
  endgenerate

  // Two single-port halves, never read and written in the same cycle
  wire [BW-1:0] half_rdata[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire writing = fill && (fill_half_reg == half);
      wire reading = drain && (drain_half_reg == half);
      bxm_ram_sp #(
          .WIDTH(BW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (writing || reading),
          .we   (writing),
          .addr (writing ? fill_addr : drain_addr),
          .wdata(beat_packed),
          .rdata(half_rdata[half])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush || state_reg == ST_SETUP) begin
      half_full_reg      <= 2'b00;
      fill_half_reg      <= 1'b0;
      fill_poly_reg      <= {PW{1'b0}};
      fill_beat_reg      <= 4'd0;
      drain_half_reg     <= 1'b0;
      drain_poly_reg     <= {PW{1'b0}};
      drain_row_reg      <= {SRW{1'b0}};
      drain_beat_reg     <= {KBW{1'b0}};
      drain_step_reg     <= 10'd0;
      drain_finished_reg <= 1'b0;
      rd_pending_reg     <= 1'b0;
      rd_half_reg        <= 1'b0;
    end else begin
      rd_pending_reg <= drain;
      rd_half_reg    <= drain_half_reg;

      if (fill) begin
        fill_beat_reg <= fill_beat_reg + BEAT_ONE;
        if (fill_beat_reg == BEAT_LAST) begin
          fill_poly_reg <= (fill_poly_reg == poly_last_reg) ? {PW{1'b0}} : fill_poly_reg + POLY_ONE;
        end
        if (fill_end) fill_half_reg <= !fill_half_reg;
      end

      if (drain) begin
        if (drain_beat_reg == KEY_BEAT_LAST) begin
          drain_beat_reg <= {KBW{1'b0}};
          if (drain_poly_reg == poly_last_reg) begin
            drain_poly_reg <= {PW{1'b0}};
            drain_row_reg  <= drain_row_reg + 1'b1;
          end else begin
            drain_poly_reg <= drain_poly_reg + POLY_ONE;
          end
        end else begin
          drain_beat_reg <= drain_beat_reg + 1'b1;
        end
        if (drain_end) begin
          drain_row_reg  <= {SRW{1'b0}};
          drain_half_reg <= !drain_half_reg;
          drain_step_reg <= drain_step_reg + 10'd1;
          if (drain_step_reg == step_last_reg) drain_finished_reg <= 1'b1;
        end
      end

      // A half turns full on its last beat and empty on its last read
      if (fill_end) half_full_reg[fill_half_reg] <= 1'b1;
      if (drain && drain_end) half_full_reg[drain_half_reg] <= 1'b0;
    end
  end

  // ==========================================================================
  // Output queue to bxm_mmul
  // ==========================================================================
  bxm_fifo #(
      .WIDTH(BW),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst      (rst || flush),
      .in_valid (rd_pending_reg),
      .in_ready (out_in_ready),
      .in_data  (half_rdata[rd_half_reg]),
      .out_valid(out_valid),
      .out_ready(key_ready && !flush),
      .out_data (out_data),
      .count    (out_count)
  );

  assign key_valid = out_valid && !flush;

  generate
    for (coef = 0; coef < COEF_PER_BEAT; coef = coef + 1) begin : g_unpack
      assign key_data[coef*64+:64] = {{(64 - MW) {1'b0}}, out_data[coef*MW+:MW]};
    end
  endgenerate

  // ==========================================================================
  // Control state
  // ==========================================================================
  wire finished = drain_finished_reg && !rd_pending_reg && !out_valid;
  reg  done_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= running && finished;
      case (state_reg)
        ST_IDLE:  if (start) state_reg <= ST_SETUP;
        ST_SETUP: state_reg <= ST_RUN;
        ST_RUN:   if (finished) state_reg <= ST_IDLE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  assign done = done_reg;
  assign idle = (state_reg == ST_IDLE);

  // The splitter in bxm_dma sees whole beats only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, out_in_ready, start_steps_last[15:10], start_polys[4:PW], target_rest[39:32], ks_data};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
