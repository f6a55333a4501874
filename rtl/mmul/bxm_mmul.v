// ============================================================================
// bxm_mmul.v : Barrett multiply lanes for dyadic ops and key MAC
// ============================================================================
`include "bxm_defs.vh"

module bxm_mmul #(
    parameter LANES  = 64,
    parameter AXI_DW = 512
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
    input  wire [             63:0] c_rsp_data,
    // Key stream
    input  wire                     ks_valid,
    output wire                     ks_ready,
    input  wire [       AXI_DW-1:0] ks_data
);

  // --------------------------------------------------------------------------
  // Sizes and codes
  // --------------------------------------------------------------------------
  localparam integer MW = `BXM_MW;
  localparam integer LPW = `BXM_LP_W;
  localparam integer ROW_W = LANES * MW;
  localparam integer READ_DEPTH = 16;
  localparam integer WRITE_DEPTH = 8;
  localparam integer RCW = $clog2(READ_DEPTH) + 1;
  localparam integer WCW = $clog2(WRITE_DEPTH) + 1;
  localparam integer RSV_W = 6;
  localparam integer LANE_LAT = 10;
  localparam integer GROUP_LANES = 4;
  localparam integer GROUPS = LANES / GROUP_LANES;
  localparam integer COEF_PER_BEAT = AXI_DW / 64;
  localparam integer KEY_BEATS = LANES / COEF_PER_BEAT;
  localparam integer KBW = $clog2(KEY_BEATS + 1);
  localparam integer LOG_LANES = $clog2(LANES);
  localparam [RSV_W-1:0] READ_LIMIT = READ_DEPTH[RSV_W-1:0];
  localparam [RSV_W-1:0] WRITE_LIMIT = WRITE_DEPTH[RSV_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CONST = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  // Staging slots for popped rows
  localparam [2:0] STAGE_NONE = 3'd0;
  localparam [2:0] STAGE_S0 = 3'd1;
  localparam [2:0] STAGE_S1 = 3'd2;
  localparam [2:0] STAGE_S2 = 3'd3;
  localparam [2:0] STAGE_S3 = 3'd4;

  // Slot word addresses
  localparam [11:0] MOD_BASE = `BXM_SLOT_MOD_BASE;
  localparam [11:0] LVL_BASE = `BXM_SLOT_LVL_BASE;
  localparam [11:0] LVL_STRIDE = `BXM_SLOT_LVL_STRIDE;
  localparam [11:0] LREC_DELTA = `BXM_LREC_DELTA;
  localparam [11:0] MREC_P = `BXM_MREC_P;
  localparam [11:0] MREC_MU = `BXM_MREC_MU;

  // --------------------------------------------------------------------------
  // Micro-op registers
  // --------------------------------------------------------------------------
  reg  [         1:0] state_reg;
  reg                 job_reg;
  reg  [         3:0] op_reg;
  reg  [     LPW-1:0] src0_reg;
  reg  [     LPW-1:0] src1_reg;
  reg  [     LPW-1:0] dst_reg;
  reg  [     LPW-1:0] count_reg;
  reg  [         1:0] logn_reg;
  reg  [         9:0] row_last_reg;
  reg  [        11:0] delta_word_reg;
  reg  [         2:0] slot_reg;
  reg  [         4:0] mi_reg;

  // Constants
  reg  [      MW-1:0] p_reg;
  reg  [      MW+4:0] mu_reg;
  reg  [      MW-1:0] delta_reg;
  reg  [         1:0] c_sent_reg;
  reg  [         1:0] c_recv_reg;

  // Read, term and write counters
  reg  [         9:0] rd_row_reg;
  reg  [     LPW-1:0] rd_index_reg;
  reg                 rd_finished_reg;
  reg  [   RSV_W-1:0] rd_inflight_reg;
  reg  [         9:0] term_row_reg;
  reg  [         2:0] term_step_reg;
  reg  [     LPW-1:0] term_digit_reg;
  reg                 term_finished_reg;
  reg  [         9:0] wr_row_reg;
  reg  [         1:0] wr_index_reg;
  reg  [   RSV_W-1:0] results_inflight_reg;
  reg  [LANE_LAT-1:0] lane_busy_reg;

  // Request hold, a request stays offered until granted
  reg                 hold_reg;
  reg                 hold_write_reg;

  // Staging rows and key row
  reg  [   ROW_W-1:0] stage0_reg;
  reg  [   ROW_W-1:0] stage1_reg;
  reg  [   ROW_W-1:0] stage2_reg;
  reg  [   ROW_W-1:0] stage3_reg;
  reg  [   ROW_W-1:0] key_row_reg;
  reg  [     KBW-1:0] key_fill_reg;

  reg                 done_reg;
  reg                 ack_reg;
  reg                 other_ack_reg;

  // --------------------------------------------------------------------------
  // Micro-op accept and constant load
  // --------------------------------------------------------------------------
  wire [         3:0] uop_op = uop[`BXM_UOP_OP];
  wire [         3:0] uop_limbs = uop[`BXM_UOP_LIMBS];
  wire [         3:0] uop_idx = uop[`BXM_UOP_IDX];
  wire [         1:0] uop_logn = uop[`BXM_UOP_LOGN];
  wire [        11:0] lvl_index = {8'd0, uop_limbs - 4'd1};
  wire [        11:0] delta_word = LVL_BASE + lvl_index * LVL_STRIDE + LREC_DELTA + {8'd0, uop_idx};
  wire [        15:0] rows_total = 16'd4096 << uop_logn;
  wire [        15:0] rows_per_lp = rows_total >> LOG_LANES;

  wire                kill_hit = kill_valid && (state_reg != ST_IDLE) && (kill_job == job_reg);
  wire                accept = uop_valid && uop_ready;
  wire                is_ptadd = (op_reg == `BXM_MMUL_PTADD);
  wire                is_keymac = (op_reg == `BXM_MMUL_KEYMAC);
  wire [         1:0] const_words = is_ptadd ? 2'd3 : 2'd2;
  wire [        11:0] mod_word = MOD_BASE + {2'b00, mi_reg, 5'd0};

  assign uop_ready = !rst && (state_reg == ST_IDLE) && !kill_valid;
  assign c_req_valid = (state_reg == ST_CONST) && (c_sent_reg != const_words);
  assign c_req_addr = {
    slot_reg,
    (c_sent_reg == 2'd0) ? mod_word + MREC_P :
                                  (c_sent_reg == 2'd1) ? mod_word + MREC_MU : delta_word_reg
  };

  always @(posedge clk) begin
    if (accept) begin
      job_reg        <= uop[`BXM_UOP_JOB];
      op_reg         <= uop_op;
      src0_reg       <= uop[`BXM_UOP_SRC0];
      src1_reg       <= uop[`BXM_UOP_SRC1];
      dst_reg        <= uop[`BXM_UOP_DST];
      count_reg      <= uop[`BXM_UOP_COUNT];
      logn_reg       <= uop_logn;
      row_last_reg   <= rows_per_lp[9:0] - 10'd1;
      delta_word_reg <= delta_word;
      slot_reg       <= uop[`BXM_UOP_SLOT];
      mi_reg         <= uop[`BXM_UOP_MI];
    end
  end

  always @(posedge clk) begin
    if (c_rsp_valid) begin
      case (c_recv_reg)
        2'd0:    p_reg <= c_rsp_data[MW-1:0];
        2'd1:    mu_reg <= c_rsp_data[MW+4:0];
        default: delta_reg <= c_rsp_data[MW-1:0];
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Source and destination lists
  // --------------------------------------------------------------------------
  reg [LPW-1:0] source_count;
  reg [LPW-1:0] rd_lp;
  reg [    1:0] wr_last_index;
  reg [LPW-1:0] wr_lp;

  always @(*) begin
    case (op_reg)
      `BXM_MMUL_COPY:   source_count = 9'd1;
      `BXM_MMUL_TENSOR: source_count = 9'd4;
      `BXM_MMUL_KEYMAC: source_count = count_reg;
      default:          source_count = 9'd2;
    endcase

    case (op_reg)
      `BXM_MMUL_TENSOR: begin
        case (rd_index_reg[1:0])
          2'd0:    rd_lp = src0_reg;
          2'd1:    rd_lp = src0_reg + count_reg;
          2'd2:    rd_lp = src1_reg;
          default: rd_lp = src1_reg + count_reg;
        endcase
      end
      `BXM_MMUL_KEYMAC: rd_lp = src0_reg + rd_index_reg;
      default:          rd_lp = rd_index_reg[0] ? src1_reg : src0_reg;
    endcase

    case (op_reg)
      `BXM_MMUL_TENSOR: wr_last_index = 2'd2;
      `BXM_MMUL_KEYMAC: wr_last_index = 2'd1;
      default:          wr_last_index = 2'd0;
    endcase

    case (wr_index_reg)
      2'd0:    wr_lp = dst_reg;
      2'd1:    wr_lp = is_keymac ? dst_reg + 9'd1 : dst_reg + count_reg;
      default: wr_lp = dst_reg + {count_reg[LPW-2:0], 1'b0};
    endcase
  end

  // --------------------------------------------------------------------------
  // Scratchpad requests, writes first
  // --------------------------------------------------------------------------
  wire             running = (state_reg == ST_RUN);
  wire             wq_valid;
  wire [ROW_W-1:0] wq_data;
  wire [  WCW-1:0] wq_count;
  wire             rq_valid;
  wire [ROW_W-1:0] rq_data;
  wire [  RCW-1:0] rq_count;

  // Read room is registered from the next reservation count, so the request
  // offered to the arbiter comes from flops only.
  reg              read_room_reg;
  wire [RSV_W-1:0] read_reserved = {{(RSV_W - RCW) {1'b0}}, rq_count} + rd_inflight_reg;
  wire             want_write = running && wq_valid;
  wire             want_read = running && !rd_finished_reg && read_room_reg;
  wire             pick_write = hold_reg ? hold_write_reg : want_write;

  assign req_valid = hold_reg || want_write || want_read;
  assign req_write = pick_write;
  assign req_mode  = `BXM_SPAD_ROW;
  assign req_job   = job_reg;
  assign req_lp    = pick_write ? wr_lp : rd_lp;
  assign req_row   = pick_write ? wr_row_reg : rd_row_reg;
  assign req_logn  = logn_reg;
  assign req_wdata = wq_data;

  wire read_grant = req_valid && req_ready && !pick_write;
  wire write_grant = req_valid && req_ready && pick_write;
  wire last_write = write_grant && (wr_row_reg == row_last_reg) && (wr_index_reg == wr_last_index);
  wire last_read = (rd_row_reg == row_last_reg) && (rd_index_reg == source_count - 9'd1);

  // --------------------------------------------------------------------------
  // Term program
  // --------------------------------------------------------------------------
  reg step_pop;
  reg [2:0] step_stage;
  reg step_term;
  reg step_first;
  reg step_last;
  reg step_sel;
  reg step_end;

  wire digit_first = (term_digit_reg == 9'd0);
  wire digit_last = (term_digit_reg == count_reg - 9'd1);

  always @(*) begin
    step_pop   = 1'b1;
    step_stage = STAGE_NONE;
    step_term  = 1'b1;
    step_first = 1'b1;
    step_last  = 1'b1;
    step_sel   = 1'b0;
    step_end   = 1'b1;
    case (op_reg)
      `BXM_MMUL_COPY: begin
      end
      `BXM_MMUL_MUL: begin
        if (term_step_reg == 3'd0) begin
          step_stage = STAGE_S0;
          step_term  = 1'b0;
          step_end   = 1'b0;
        end
      end
      `BXM_MMUL_TENSOR: begin
        case (term_step_reg)
          3'd0: begin
            step_stage = STAGE_S0;
            step_term  = 1'b0;
            step_end   = 1'b0;
          end
          3'd1: begin
            step_stage = STAGE_S1;
            step_term  = 1'b0;
            step_end   = 1'b0;
          end
          3'd2: begin
            step_stage = STAGE_S2;
            step_end   = 1'b0;
          end
          3'd3: begin
            step_pop  = 1'b0;
            step_sel  = 1'b1;
            step_last = 1'b0;
            step_end  = 1'b0;
          end
          3'd4: begin
            step_stage = STAGE_S3;
            step_sel   = 1'b1;
            step_first = 1'b0;
            step_end   = 1'b0;
          end
          default: begin
            step_pop = 1'b0;
          end
        endcase
      end
      `BXM_MMUL_KEYMAC: begin
        step_first = digit_first;
        step_last  = digit_last;
        if (term_step_reg == 3'd0) begin
          step_stage = STAGE_S0;
          step_end   = 1'b0;
        end else begin
          step_pop = 1'b0;
          step_sel = 1'b1;
          step_end = digit_last;
        end
      end
      default: begin
        // ADD, SUB and PTADD: a 1 + b c with c = 1, p - 1 or Delta
        if (term_step_reg == 3'd0) begin
          step_last = 1'b0;
          step_end  = 1'b0;
        end else begin
          step_first = 1'b0;
        end
      end
    endcase
  end

  wire [RSV_W-1:0] results_reserved = {{(RSV_W - WCW) {1'b0}}, wq_count} + results_inflight_reg;
  wire key_full = (key_fill_reg == KEY_BEATS[KBW-1:0]);
  wire step_needs_key = step_term && is_keymac;
  wire       step_ok = running && !term_finished_reg && (!step_pop || rq_valid) &&
                       (!step_needs_key || key_full) &&
                       (!(step_term && step_last) || (results_reserved < WRITE_LIMIT));
  wire term_fire = step_ok && step_term;
  wire pop_fire = step_ok && step_pop;
  wire key_take = step_ok && step_needs_key;
  wire result_start = term_fire && step_last;
  wire result_out;
  wire ks_take = ks_valid && ks_ready;

  // Next term step, from which the lane groups register their selects
  reg [2:0] term_step_next;

  always @(*) begin
    term_step_next = term_step_reg;
    if (accept) begin
      term_step_next = 3'd0;
    end else if (step_ok) begin
      if (step_end || (is_keymac && (term_step_reg == 3'd1))) begin
        term_step_next = 3'd0;
      end else begin
        term_step_next = term_step_reg + 3'd1;
      end
    end
  end

  // Staging
  always @(posedge clk) begin
    if (pop_fire) begin
      case (step_stage)
        STAGE_S0: stage0_reg <= rq_data;
        STAGE_S1: stage1_reg <= rq_data;
        STAGE_S2: stage2_reg <= rq_data;
        STAGE_S3: stage3_reg <= rq_data;
        default:  ;
      endcase
    end
  end

  // Key row gather
  integer beat_coef;

  assign ks_ready = running && is_keymac && (!key_full || key_take);

  always @(posedge clk) begin
    if (ks_take) begin
      for (beat_coef = 0; beat_coef < COEF_PER_BEAT; beat_coef = beat_coef + 1) begin
        key_row_reg[(key_fill_reg[KBW-2:0]*COEF_PER_BEAT+beat_coef)*MW+:MW] <=
            ks_data[beat_coef*64+:MW];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane groups
  // --------------------------------------------------------------------------
  // Every lane pin is driven straight from a register. A value that all
  // lanes take is registered once per group of GROUP_LANES lanes, so that no
  // copy reaches across the spread of lane macros.
  localparam integer MUW = MW + 5;
  localparam integer GROUP_W = GROUP_LANES * MW;

  reg  [        MW-1:0] p_minus_one_reg;
  wire [    GROUPS-1:0] group_valid;
  wire [    GROUPS-1:0] group_first;
  wire [    GROUPS-1:0] group_last;
  wire [    GROUPS-1:0] group_sel;
  wire [ GROUPS*MW-1:0] group_p;
  wire [GROUPS*MUW-1:0] group_mu;
  wire [     ROW_W-1:0] lane_x;
  wire [     ROW_W-1:0] lane_y;

  always @(posedge clk) begin
    p_minus_one_reg <= p_reg - {{(MW - 1) {1'b0}}, 1'b1};
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      bxm_mmul_group #(
          .LANES(GROUP_LANES),
          .MW   (MW)
      ) u_group (
          .clk           (clk),
          .rst           (rst),
          .term_fire     (term_fire),
          .op            (op_reg),
          .term_step_next(term_step_next),
          .step_first    (step_first),
          .step_last     (step_last),
          .step_sel      (step_sel),
          .p             (p_reg),
          .mu            (mu_reg),
          .p_minus_one   (p_minus_one_reg),
          .delta         (delta_reg),
          .pop_row       (rq_data[group*GROUP_W+:GROUP_W]),
          .stage0_row    (stage0_reg[group*GROUP_W+:GROUP_W]),
          .stage1_row    (stage1_reg[group*GROUP_W+:GROUP_W]),
          .stage2_row    (stage2_reg[group*GROUP_W+:GROUP_W]),
          .stage3_row    (stage3_reg[group*GROUP_W+:GROUP_W]),
          .key_row       (key_row_reg[group*GROUP_W+:GROUP_W]),
          .lane_valid    (group_valid[group]),
          .lane_first    (group_first[group]),
          .lane_last     (group_last[group]),
          .lane_sel      (group_sel[group]),
          .lane_p        (group_p[group*MW+:MW]),
          .lane_mu       (group_mu[group*MUW+:MUW]),
          .lane_x        (lane_x[group*GROUP_W+:GROUP_W]),
          .lane_y        (lane_y[group*GROUP_W+:GROUP_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  wire [LANES-1:0] lane_valid;
  wire [ROW_W-1:0] lane_result;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer GROUP = lane / GROUP_LANES;

      bxm_mmul_lane #(
          .MW(MW)
      ) u_lane (
          .clk      (clk),
          .rst      (rst),
          .p        (group_p[GROUP*MW+:MW]),
          .mu       (group_mu[GROUP*MUW+:MUW]),
          .in_valid (group_valid[GROUP]),
          .in_x     (lane_x[lane*MW+:MW]),
          .in_y     (lane_y[lane*MW+:MW]),
          .in_first (group_first[GROUP]),
          .in_last  (group_last[GROUP]),
          .in_sel   (group_sel[GROUP]),
          .out_valid(lane_valid[lane]),
          .out_r    (lane_result[lane*MW+:MW])
      );
    end
  endgenerate

  // Results are counted on the issue side, so no lane output feeds control
  // logic and each result row goes straight into the write queue.
  reg [LANE_LAT-1:0] result_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      result_pipe_reg <= {LANE_LAT{1'b0}};
    end else begin
      result_pipe_reg <= {result_pipe_reg[LANE_LAT-2:0], result_start};
    end
  end

  assign result_out = result_pipe_reg[LANE_LAT-1];

  // --------------------------------------------------------------------------
  // Read and write queues
  // --------------------------------------------------------------------------
  wire flushing = (state_reg == ST_FLUSH);
  wire rq_in_ready;
  wire wq_in_ready;

  bxm_fifo_ram #(
      .WIDTH(ROW_W),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .clk      (clk),
      .rst      (rst || (flushing && (rd_inflight_reg == {RSV_W{1'b0}}))),
      .in_valid (rd_valid),
      .in_ready (rq_in_ready),
      .in_data  (rd_data),
      .out_valid(rq_valid),
      .out_ready(pop_fire),
      .out_data (rq_data),
      .count    (rq_count)
  );

  bxm_fifo_ram #(
      .WIDTH(ROW_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk      (clk),
      .rst      (rst || flushing),
      .in_valid (result_out && !flushing),
      .in_ready (wq_in_ready),
      .in_data  (lane_result),
      .out_valid(wq_valid),
      .out_ready(write_grant),
      .out_data (wq_data),
      .count    (wq_count)
  );

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  wire quiet = (rd_inflight_reg == {RSV_W{1'b0}}) && (lane_busy_reg == {LANE_LAT{1'b0}}) &&
               (c_sent_reg == c_recv_reg) && !hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg            <= ST_IDLE;
      c_sent_reg           <= 2'd0;
      c_recv_reg           <= 2'd0;
      rd_row_reg           <= 10'd0;
      rd_index_reg         <= {LPW{1'b0}};
      rd_finished_reg      <= 1'b0;
      rd_inflight_reg      <= {RSV_W{1'b0}};
      read_room_reg        <= 1'b0;
      term_row_reg         <= 10'd0;
      term_step_reg        <= 3'd0;
      term_digit_reg       <= {LPW{1'b0}};
      term_finished_reg    <= 1'b0;
      wr_row_reg           <= 10'd0;
      wr_index_reg         <= 2'd0;
      results_inflight_reg <= {RSV_W{1'b0}};
      lane_busy_reg        <= {LANE_LAT{1'b0}};
      hold_reg             <= 1'b0;
      hold_write_reg       <= 1'b0;
      key_fill_reg         <= {KBW{1'b0}};
      done_reg             <= 1'b0;
      ack_reg              <= 1'b0;
      other_ack_reg        <= 1'b0;
    end else begin
      done_reg <= last_write && running && !kill_hit;

      // A kill of a job held here is answered once the pipeline is quiet, any
      // other kill one cycle later, so two answers never share a pulse
      ack_reg  <= (flushing && quiet) || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!(flushing && quiet)) begin
        other_ack_reg <= 1'b0;
      end

      // Outstanding work counters
      lane_busy_reg <= {lane_busy_reg[LANE_LAT-2:0], term_fire};
      rd_inflight_reg <= rd_inflight_reg + {{(RSV_W - 1) {1'b0}}, read_grant}
                                         - {{(RSV_W - 1) {1'b0}}, rd_valid};
      read_room_reg <= (read_reserved + {{(RSV_W - 1) {1'b0}}, read_grant}
                                      - {{(RSV_W - 1) {1'b0}}, pop_fire}) < READ_LIMIT;
      results_inflight_reg <= results_inflight_reg + {{(RSV_W - 1) {1'b0}}, result_start}
                                                   - {{(RSV_W - 1) {1'b0}}, result_out};
      if (c_req_valid && c_req_ready) c_sent_reg <= c_sent_reg + 2'd1;
      if (c_rsp_valid) c_recv_reg <= c_recv_reg + 2'd1;
      hold_reg       <= req_valid && !req_ready;
      hold_write_reg <= pick_write;

      // Key row fill
      if (ks_take) begin
        key_fill_reg <= (key_take ? {KBW{1'b0}} : key_fill_reg) + {{(KBW - 1) {1'b0}}, 1'b1};
      end else if (key_take) begin
        key_fill_reg <= {KBW{1'b0}};
      end

      // Read walk
      if (read_grant) begin
        if (rd_index_reg == source_count - 9'd1) begin
          rd_index_reg <= {LPW{1'b0}};
          rd_row_reg   <= rd_row_reg + 10'd1;
        end else begin
          rd_index_reg <= rd_index_reg + 9'd1;
        end
        if (last_read) rd_finished_reg <= 1'b1;
      end

      // Term walk
      term_step_reg <= term_step_next;
      if (step_ok) begin
        if (step_end) begin
          term_digit_reg <= {LPW{1'b0}};
          term_row_reg   <= term_row_reg + 10'd1;
          if (term_row_reg == row_last_reg) term_finished_reg <= 1'b1;
        end else if (is_keymac && (term_step_reg == 3'd1)) begin
          term_digit_reg <= term_digit_reg + 9'd1;
        end
      end

      // Write walk
      if (write_grant) begin
        if (wr_index_reg == wr_last_index) begin
          wr_index_reg <= 2'd0;
          wr_row_reg   <= wr_row_reg + 10'd1;
        end else begin
          wr_index_reg <= wr_index_reg + 2'd1;
        end
      end

      // Micro-op state
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg         <= ST_CONST;
            c_sent_reg        <= 2'd0;
            c_recv_reg        <= 2'd0;
            rd_row_reg        <= 10'd0;
            rd_index_reg      <= {LPW{1'b0}};
            rd_finished_reg   <= 1'b0;
            term_row_reg      <= 10'd0;
            term_digit_reg    <= {LPW{1'b0}};
            term_finished_reg <= 1'b0;
            wr_row_reg        <= 10'd0;
            wr_index_reg      <= 2'd0;
            key_fill_reg      <= {KBW{1'b0}};
          end
        end
        ST_CONST: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (c_recv_reg == const_words) begin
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

  // Fields and lanes that this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_W-1:59], c_rsp_data[63:MW+5], rows_per_lp[15:10],
                     lane_valid, rq_in_ready, wq_in_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
