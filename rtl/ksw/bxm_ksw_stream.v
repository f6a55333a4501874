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
  localparam integer POLYS = 2 * LMAX;
  localparam integer PW = $clog2(POLYS);
  localparam integer DEPTH = POLYS * STEP_BEATS;
  localparam integer AW = $clog2(DEPTH);
  localparam integer BW = COEF_PER_BEAT * MW;
  localparam integer OUT_DEPTH = 4;
  localparam integer STEPS_HELD = 3;
  localparam integer BEAT_LOG = $clog2(BEAT_BYTES);
  localparam integer LOG_SB_BYTES = LOG_SB + BEAT_LOG;

  // Steps per polynomial are N / (16 COEF_PER_BEAT)
  localparam integer LOG_STEP_COEFS = LOG_SB + $clog2(COEF_PER_BEAT);

  localparam [3:0] OUT_LIMIT = OUT_DEPTH[3:0];
  localparam [PW-1:0] POLY_ONE = 1;
  localparam [3:0] BEAT_ONE = 1;
  localparam [3:0] BEAT_LAST = 4'd15;
  localparam [4:0] STEP_LEN = 5'd16;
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
  reg  [  10:0] steps_reg;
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
      steps_reg       <= start_steps[10:0];
      poly_stride_reg <= 40'd32768 << start_logn;
      first_reg       <= (start_target == 4'd0);
      mi_reg          <= (start_target == 4'd0) ? `BXM_MI_P : {1'b0, start_target - 4'd1};
    end
  end

  // ==========================================================================
  // Request walk, rounds of one request per polynomial
  // ==========================================================================
  // The 64-byte header leaves each polynomial off the 16-beat grid. Round 0
  // reads the lead beats up to the grid, rounds 1 to steps - 1 read 16 aligned
  // beats, and the last round reads the rest, so no request crosses 4 KiB and
  // only the first and last of each polynomial are short.
  reg  [            10:0] rq_round_reg;
  reg  [          PW-1:0] rq_poly_reg;
  reg  [             4:0] rq_len_reg;
  reg                     rq_finished_reg;
  reg  [            39:0] round_addr_reg;
  reg  [            31:0] round_remain_reg;
  reg  [            39:0] poly_addr_reg;
  reg  [            31:0] poly_remain_reg;
  reg                     first_sent_reg;
  reg  [             3:0] lead_reg;

  reg                     slot_valid_reg;
  reg  [            39:0] slot_addr_reg;
  reg  [            23:0] slot_bytes_reg;
  reg  [            31:0] slot_after_reg;
  reg                     slot_first_reg;

  wire                    running = (state_reg == ST_RUN);
  wire                    slot_free = !slot_valid_reg || ks_req_ready;
  wire                    load = running && !flush && slot_free && !rq_finished_reg;

  // Offsets of the target block, j l and (l + 1 - j) l polynomial pairs
  wire [            39:0] target_offset = ({32'd0, jl_reg} << shift_reg) | 40'd64;
  wire [            39:0] target_rest = {32'd0, rest_reg} << shift_reg;
  wire [            39:0] block_addr = key_reg + target_offset;

  // Lead beats from the body start to the 16-beat grid
  wire [LOG_SB_BYTES-1:0] lead_bytes = {LOG_SB_BYTES{1'b0}} - block_addr[LOG_SB_BYTES-1:0];
  wire [             3:0] setup_lead = lead_bytes[LOG_SB_BYTES-1:BEAT_LOG];
  wire [             4:0] setup_len = (setup_lead == 4'd0) ? STEP_LEN : {1'b0, setup_lead};
  wire [            10:0] setup_round = (setup_lead == 4'd0) ? 11'd1 : 11'd0;

  wire [            23:0] rq_bytes = {19'd0, rq_len_reg} << BEAT_LOG;
  wire                    round_end = (rq_poly_reg == poly_last_reg);
  wire [            10:0] next_round = rq_round_reg + 11'd1;
  wire [             4:0] next_len = (next_round == steps_reg) ? (STEP_LEN - {1'b0, lead_reg}) : STEP_LEN;

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg  <= 1'b0;
      slot_first_reg  <= 1'b0;
      first_sent_reg  <= 1'b0;
      rq_round_reg    <= 11'd0;
      rq_poly_reg     <= {PW{1'b0}};
      rq_len_reg      <= 5'd0;
      rq_finished_reg <= 1'b0;
      lead_reg        <= 4'd0;
    end else begin
      if (flush) begin
        slot_valid_reg <= 1'b0;
      end else if (slot_free) begin
        slot_valid_reg <= load;
      end

      if (state_reg == ST_SETUP) begin
        rq_round_reg     <= setup_round;
        rq_poly_reg      <= {PW{1'b0}};
        rq_len_reg       <= setup_len;
        rq_finished_reg  <= 1'b0;
        first_sent_reg   <= 1'b0;
        lead_reg         <= setup_lead;
        round_addr_reg   <= block_addr;
        round_remain_reg <= target_rest[31:0];
        poly_addr_reg    <= block_addr;
        poly_remain_reg  <= target_rest[31:0];
      end else if (load) begin
        slot_first_reg <= first_reg && !first_sent_reg;
        first_sent_reg <= 1'b1;
        slot_addr_reg  <= poly_addr_reg;
        slot_bytes_reg <= rq_bytes;
        slot_after_reg <= poly_remain_reg - {8'd0, rq_bytes};

        if (round_end) begin
          rq_poly_reg      <= {PW{1'b0}};
          rq_round_reg     <= next_round;
          rq_len_reg       <= next_len;
          round_addr_reg   <= round_addr_reg + {16'd0, rq_bytes};
          round_remain_reg <= round_remain_reg - {8'd0, rq_bytes};
          poly_addr_reg    <= round_addr_reg + {16'd0, rq_bytes};
          poly_remain_reg  <= round_remain_reg - {8'd0, rq_bytes};
          if (rq_round_reg == steps_reg) rq_finished_reg <= 1'b1;
        end else begin
          rq_poly_reg     <= rq_poly_reg + POLY_ONE;
          poly_addr_reg   <= poly_addr_reg + poly_stride_reg;
          poly_remain_reg <= poly_remain_reg - poly_stride_reg[31:0];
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
  // Reorder buffer, three steps deep
  // ==========================================================================
  // A round ends the step before it and starts the next, so one step fills
  // its tail while the following one fills its head and a third drains.
  reg  [    2:0] full_reg;
  reg  [   10:0] fill_round_reg;
  reg  [    4:0] fill_len_reg;
  reg  [    4:0] fill_count_reg;
  reg  [ PW-1:0] fill_poly_reg;
  reg  [    3:0] fill_start_reg;
  reg  [    1:0] fill_round_buf_reg;
  reg  [    3:0] fill_beat_reg;
  reg  [    1:0] fill_buf_reg;
  reg  [    1:0] drain_buf_reg;
  reg  [ PW-1:0] drain_poly_reg;
  reg  [SRW-1:0] drain_row_reg;
  reg  [KBW-1:0] drain_beat_reg;
  reg  [    9:0] drain_step_reg;
  reg            drain_finished_reg;
  reg            rd_pending_reg;
  reg  [    1:0] rd_buf_reg;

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

  assign ks_ready = running && !flush && !full_reg[fill_buf_reg];
  wire fill = ks_valid && ks_ready;
  wire fill_poly_end = fill && (fill_count_reg == fill_len_reg - 5'd1);
  wire fill_round_end = fill_poly_end && (fill_poly_reg == poly_last_reg);
  wire fill_step_done = fill_round_end && (fill_round_reg != 11'd0);
  wire [AW-1:0] fill_addr = {fill_poly_reg, fill_beat_reg};
  wire [10:0] fill_next_round = fill_round_reg + 11'd1;
  wire [1:0] fill_next_buf = (fill_round_buf_reg == 2'd2) ? 2'd0 : fill_round_buf_reg + 2'd1;

  // Drain in term order: row, digit, component, beat
  wire drain_room = ({1'b0, out_count} + {3'd0, rd_pending_reg}) < OUT_LIMIT;
  wire drain = running && !flush && full_reg[drain_buf_reg] && drain_room;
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

  // Single-port step buffers, never read and written in the same cycle
  wire [BW-1:0] buf_rdata[0:STEPS_HELD-1];

  genvar part;
  generate
    for (part = 0; part < STEPS_HELD; part = part + 1) begin : g_step
      wire writing = fill && (fill_buf_reg == part);
      wire reading = drain && (drain_buf_reg == part);
      bxm_ram_sp #(
          .WIDTH(BW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (writing || reading),
          .we   (writing),
          .addr (writing ? fill_addr : drain_addr),
          .wdata(beat_packed),
          .rdata(buf_rdata[part])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush || state_reg == ST_SETUP) begin
      full_reg           <= 3'b000;
      fill_round_reg     <= setup_round;
      fill_len_reg       <= setup_len;
      fill_count_reg     <= 5'd0;
      fill_poly_reg      <= {PW{1'b0}};
      fill_start_reg     <= 4'd0;
      fill_round_buf_reg <= 2'd0;
      fill_beat_reg      <= 4'd0;
      fill_buf_reg       <= 2'd0;
      drain_buf_reg      <= 2'd0;
      drain_poly_reg     <= {PW{1'b0}};
      drain_row_reg      <= {SRW{1'b0}};
      drain_beat_reg     <= {KBW{1'b0}};
      drain_step_reg     <= 10'd0;
      drain_finished_reg <= 1'b0;
      rd_pending_reg     <= 1'b0;
      rd_buf_reg         <= 2'd0;
    end else begin
      rd_pending_reg <= drain;
      rd_buf_reg     <= drain_buf_reg;

      if (fill) begin
        fill_count_reg <= fill_count_reg + 5'd1;
        fill_beat_reg  <= fill_beat_reg + BEAT_ONE;
        if (fill_beat_reg == BEAT_LAST) begin
          fill_buf_reg <= (fill_buf_reg == 2'd2) ? 2'd0 : fill_buf_reg + 2'd1;
        end
      end

      // Each polynomial of a round restarts at the round's first beat
      if (fill_round_end) begin
        fill_round_reg <= fill_next_round;
        fill_len_reg   <= (fill_next_round == steps_reg) ? (STEP_LEN - {1'b0, lead_reg}) : STEP_LEN;
        fill_count_reg <= 5'd0;
        fill_poly_reg  <= {PW{1'b0}};
        fill_start_reg <= lead_reg;
        fill_beat_reg  <= lead_reg;
        if (fill_round_reg != 11'd0) begin
          fill_round_buf_reg <= fill_next_buf;
          fill_buf_reg       <= fill_next_buf;
        end else begin
          fill_buf_reg <= fill_round_buf_reg;
        end
      end else if (fill_poly_end) begin
        fill_count_reg <= 5'd0;
        fill_poly_reg  <= fill_poly_reg + POLY_ONE;
        fill_beat_reg  <= fill_start_reg;
        fill_buf_reg   <= fill_round_buf_reg;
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
          drain_buf_reg  <= (drain_buf_reg == 2'd2) ? 2'd0 : drain_buf_reg + 2'd1;
          drain_step_reg <= drain_step_reg + 10'd1;
          if (drain_step_reg == step_last_reg) drain_finished_reg <= 1'b1;
        end
      end

      // A step turns full when the round after it ends, and empty on its last read
      if (fill_step_done) full_reg[fill_round_buf_reg] <= 1'b1;
      if (drain && drain_end) full_reg[drain_buf_reg] <= 1'b0;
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
      .in_data  (buf_rdata[rd_buf_reg]),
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
  wire unused_ok = &{1'b0, out_in_ready, start_steps_last[15:10], start_steps[15:11], lead_bytes[BEAT_LOG-1:0], start_polys[4:PW], target_rest[39:32], ks_data};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
