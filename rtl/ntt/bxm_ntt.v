// ============================================================================
// bxm_ntt.v : two-pass negacyclic NTT and INTT on scratchpad LPs
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt #(
    parameter LANES    = 64,
    parameter LOGN_MAX = 14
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
    // Lane-use counters
    output wire                     ntt_active,
    output wire                     ntt_fire
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer MW = `BXM_MW;
  localparam integer LPW = `BXM_LP_W;
  localparam integer ROW_W = LANES * MW;
  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer LOG_BEAT = LOG_LANES + 1;
  localparam integer LOG_BUF = LOG_BEAT + 4;
  localparam integer BUF_ROWS = 32;
  localparam integer SEEDS = 14;
  localparam integer RD_LAT = `BXM_SPAD_RD_LAT;
  localparam integer TW_LAT = 8;
  localparam integer BF_LAT = 10;
  localparam integer WB_LAT = TW_LAT + BF_LAT;
  localparam integer CONST_WORDS = 4 + SEEDS;

  // Batch counters reach 2 N / 2^LOG_BUF
  localparam integer KW = LOGN_MAX - LOG_BUF + 2;
  localparam [KW-1:0] ONE_BATCH = 1;
  localparam [KW-1:0] TWO_BATCHES = 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CONST = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;


  localparam [1:0] XFORM_NONE = 2'd0;
  localparam [1:0] XFORM_RED = 2'd1;
  localparam [1:0] XFORM_LIFT = 2'd2;

  `include "bxm_ntt_defs.vh"

  // --------------------------------------------------------------------------
  // Pass geometry
  // --------------------------------------------------------------------------
  // Stride pass: groups of A = N / G, contiguous pass: groups of G
  function automatic [2:0] group_log;
    input stride;
    input [3:0] logn;
    begin
      if (stride) group_log = (logn == 4'd14) ? 3'd7 : 3'd6;
      else group_log = (logn == 4'd12) ? 3'd6 : 3'd7;
    end
  endfunction


  // --------------------------------------------------------------------------
  // Micro-op registers and constants
  // --------------------------------------------------------------------------
  reg [1:0] state_reg;
  reg job_reg;
  reg inverse_reg;
  reg [1:0] xform_reg;
  reg [LPW-1:0] src_reg;
  reg [LPW-1:0] dst_reg;
  reg [1:0] logn_code_reg;
  reg [3:0] logn_reg;
  reg [2:0] slot_reg;
  reg [4:0] mi_reg;
  reg [KW-1:0] batches_reg;
  reg [4:0] c_sent_reg;
  reg [4:0] c_recv_reg;

  reg [MW-1:0] p_reg;
  reg [MW+4:0] mu_reg;
  reg [MW-1:0] ninv_reg;
  reg [31:0] plain_t_reg;
  reg [MW-1:0] seed_reg[0:SEEDS-1];

  wire [3:0] uop_op = uop[`BXM_UOP_OP];
  wire accept = uop_valid && uop_ready;
  wire kill_hit = kill_valid && (state_reg != ST_IDLE) && (kill_job == job_reg);
  wire flushing = (state_reg == ST_FLUSH);
  wire running = (state_reg == ST_RUN);
  wire [3:0] uop_logn = 4'd12 + {2'b00, uop[`BXM_UOP_LOGN]};

  assign uop_ready = (state_reg == ST_IDLE) && !kill_valid;

  // Constant words: p, mu, N^-1, t, then the fourteen seeds of the direction
  wire [11:0] mod_word = `BXM_SLOT_MOD_BASE + {2'b00, mi_reg, 5'd0};
  wire [11:0] seed_base = mod_word + (inverse_reg ? `BXM_MREC_PSI_INV : `BXM_MREC_PSI_FWD);
  reg  [11:0] c_word;

  always @(*) begin
    case (c_sent_reg)
      5'd0:    c_word = mod_word + `BXM_MREC_P;
      5'd1:    c_word = mod_word + `BXM_MREC_MU;
      5'd2:    c_word = mod_word + `BXM_MREC_NINV;
      5'd3:    c_word = `BXM_SLOT_W_T;
      default: c_word = seed_base + {7'd0, c_sent_reg} - 12'd4;
    endcase
  end

  assign c_req_valid = (state_reg == ST_CONST) && (c_sent_reg != CONST_WORDS[4:0]);
  assign c_req_addr  = {slot_reg, c_word};

  always @(posedge clk) begin
    if (accept) begin
      job_reg <= uop[`BXM_UOP_JOB];
      inverse_reg <= (uop_op == `BXM_NTT_INV);
      xform_reg     <= (uop_op == `BXM_NTT_FWD_RED) ? XFORM_RED :
                       (uop_op == `BXM_NTT_FWD_LIFT) ? XFORM_LIFT : XFORM_NONE;
      src_reg <= uop[`BXM_UOP_SRC0];
      dst_reg <= uop[`BXM_UOP_DST];
      logn_code_reg <= uop[`BXM_UOP_LOGN];
      logn_reg <= uop_logn;
      slot_reg <= uop[`BXM_UOP_SLOT];
      mi_reg <= uop[`BXM_UOP_MI];
      batches_reg <= TWO_BATCHES << (uop_logn - LOG_BUF[3:0]);
    end
  end

  wire [3:0] seed_recv_index = c_recv_reg[3:0] - 4'd4;

  always @(posedge clk) begin
    if (c_rsp_valid) begin
      case (c_recv_reg)
        5'd0:    p_reg <= c_rsp_data[MW-1:0];
        5'd1:    mu_reg <= c_rsp_data[MW+4:0];
        5'd2:    ninv_reg <= c_rsp_data[MW-1:0];
        5'd3:    plain_t_reg <= c_rsp_data[31:0];
        default: seed_reg[seed_recv_index] <= c_rsp_data[MW-1:0];
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Batch bookkeeping
  // --------------------------------------------------------------------------
  // Batches run through load, compute and store, alternating between two
  // buffers. The second pass loads only after every first-pass store.
  reg [KW-1:0] load_next_reg;
  reg [KW-1:0] load_done_reg;
  reg [KW-1:0] compute_next_reg;
  reg [KW-1:0] compute_done_reg;
  reg [KW-1:0] store_next_reg;
  reg [KW-1:0] store_done_reg;

  wire [KW-1:0] half_batches = batches_reg >> 1;
  wire pass_of_load = (load_next_reg >= half_batches);
  wire store_ready = (store_next_reg != compute_done_reg);
  wire                   load_ready = (load_next_reg != batches_reg) &&
                                      (load_next_reg < store_done_reg + TWO_BATCHES) &&
                                      (!pass_of_load || (store_done_reg >= half_batches));

  // --------------------------------------------------------------------------
  // Scratchpad port
  // --------------------------------------------------------------------------
  reg port_busy_reg;
  reg port_store_reg;
  reg [KW-1:0] port_batch_reg;
  reg [4:0] port_row_reg;
  reg hold_reg;

  wire [         KW-1:0] port_in_pass = (port_batch_reg >= half_batches) ? port_batch_reg - half_batches :
                                                                           port_batch_reg;
  wire port_pass = (port_batch_reg >= half_batches);
  wire port_stride = inverse_reg ? port_pass : !port_pass;
  wire [2:0] port_loge = group_log(port_stride, logn_reg);
  wire [2:0] port_rows_log = port_loge - LOG_LANES[2:0];
  wire [5:0] port_groups_log = LOG_BUF[5:0] - {3'd0, port_loge};
  wire [3:0] port_brv_bits = logn_reg - {1'b0, port_loge};

  // Contiguous groups go in bit-reversed order so the group scales step by one
  wire [           15:0] port_group_linear = ({{(16 - KW) {1'b0}}, port_in_pass} << port_groups_log) +
                                               ({11'd0, port_row_reg} >> port_rows_log);
  wire [6:0] port_group_brv;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin : g_brv
      assign port_group_brv[bit_index] = (port_brv_bits == 4'd7) ? port_group_linear[6-bit_index] :
                                         (bit_index < 6) ? port_group_linear[5-bit_index] : 1'b0;
    end
  endgenerate

  wire [15:0] port_row_in_group = {11'd0, port_row_reg} & ((16'd1 << port_rows_log) - 16'd1);
  wire [           15:0] port_spad_row = port_stride ?
                                       ({{(16 - KW) {1'b0}}, port_in_pass} << 5) + {11'd0, port_row_reg} :
                                       ({9'd0, port_group_brv} << port_rows_log) + port_row_in_group;
  wire [1:0] port_logc = logc_of(port_loge);
  wire port_copy = port_loge[0] ^ (inverse_reg && port_stride);

  // Store rows are read from the buffer one cycle ahead of their request
  reg store_kick_reg;
  reg store_have_reg;
  wire grant;
  wire port_last;
  wire store_fetch = port_store_reg && (store_kick_reg || (grant && !port_last));
  wire [4:0] store_fetch_row = store_kick_reg ? port_row_reg : port_row_reg + 5'd1;
  wire [ROW_W-1:0] store_data;

  assign req_valid = port_busy_reg && (!port_store_reg || store_have_reg) && (running || hold_reg);
  assign req_write = port_store_reg;
  assign req_mode  = port_stride ? `BXM_SPAD_STRIDE : `BXM_SPAD_ROW;
  assign req_job   = job_reg;
  assign req_lp    = (port_store_reg || port_pass) ? dst_reg : src_reg;
  assign req_row   = port_spad_row[9:0];
  assign req_logn  = logn_code_reg;
  assign req_wdata = store_data;
  assign grant     = req_valid && req_ready;
  assign port_last = (port_row_reg == BUF_ROWS[4:0] - 5'd1);

  // Read tags, one per read in flight
  reg     [RD_LAT-1:0] tag_valid_reg;
  reg     [RD_LAT-1:0] tag_last_reg;
  reg     [RD_LAT-1:0] tag_xform_reg;
  reg     [       4:0] tag_row_reg    [0:RD_LAT-1];
  reg     [       1:0] tag_logc_reg   [0:RD_LAT-1];
  reg     [RD_LAT-1:0] tag_buffer_reg;
  integer              tag;

  always @(posedge clk) begin
    tag_row_reg[0]  <= port_row_reg;
    tag_logc_reg[0] <= port_logc;
    tag_buffer_reg  <= {tag_buffer_reg[RD_LAT-2:0], port_batch_reg[0]};
    for (tag = 1; tag < RD_LAT; tag = tag + 1) begin
      tag_row_reg[tag]  <= tag_row_reg[tag-1];
      tag_logc_reg[tag] <= tag_logc_reg[tag-1];
    end
  end

  // --------------------------------------------------------------------------
  // Compute sequencer
  // --------------------------------------------------------------------------
  wire [2:0] base_rounds;
  wire table_done;

  reg compute_busy_reg;
  reg [2:0] compute_step_reg;
  reg [4:0] compute_op_reg;

  wire compute_pass = (compute_next_reg >= half_batches);
  wire compute_stride = inverse_reg ? compute_pass : !compute_pass;
  wire [2:0] compute_loge = group_log(compute_stride, logn_reg);
  wire compute_scale = inverse_reg && compute_stride && (compute_step_reg == compute_loge);
  wire [            2:0] compute_stage = inverse_reg ? compute_loge - 3'd1 - compute_step_reg : compute_step_reg;
  wire [4:0] compute_op_last = compute_scale ? 5'd31 : 5'd15;
  wire                   compute_step_last = inverse_reg && compute_stride ? compute_scale :
                                             (compute_step_reg == compute_loge - 3'd1);
  // The forward stride pass starts while the base table is still being built
  wire stage_ready = !compute_stride || compute_scale || (compute_stage <= base_rounds);
  wire issue = compute_busy_reg && running && stage_ready;
  wire issue_last = issue && compute_step_last && (compute_op_reg == compute_op_last);
  wire [1:0] issue_mode = compute_scale ? MODE_SCALE : inverse_reg ? MODE_GS : MODE_CT;
  wire                   compute_start = running && !compute_busy_reg &&
                                         (compute_stride || table_done) &&
                                         (compute_next_reg != batches_reg) &&
                                         (load_done_reg > compute_next_reg);

  // Operation pipeline: twiddle multiply, then butterfly, then write-back
  reg [WB_LAT-1:0] op_valid_pipe_reg;
  reg [WB_LAT-1:0] op_last_pipe_reg;
  reg [4:0] op_index_pipe_reg[0:WB_LAT-1];
  reg [1:0] op_mode_pipe_reg[0:WB_LAT-1];
  reg [2:0] op_loge_pipe_reg[0:WB_LAT-1];
  reg op_buffer_pipe_reg[0:WB_LAT-1];
  reg op_copy_pipe_reg[0:WB_LAT-1];
  integer op_stage;

  always @(posedge clk) begin
    op_index_pipe_reg[0]  <= compute_op_reg;
    op_mode_pipe_reg[0]   <= issue_mode;
    op_loge_pipe_reg[0]   <= compute_loge;
    op_buffer_pipe_reg[0] <= compute_next_reg[0];
    op_copy_pipe_reg[0]   <= compute_step_reg[0];
    for (op_stage = 1; op_stage < WB_LAT; op_stage = op_stage + 1) begin
      op_index_pipe_reg[op_stage]  <= op_index_pipe_reg[op_stage-1];
      op_mode_pipe_reg[op_stage]   <= op_mode_pipe_reg[op_stage-1];
      op_loge_pipe_reg[op_stage]   <= op_loge_pipe_reg[op_stage-1];
      op_buffer_pipe_reg[op_stage] <= op_buffer_pipe_reg[op_stage-1];
      op_copy_pipe_reg[op_stage]   <= op_copy_pipe_reg[op_stage-1];
    end
  end

  wire       read_valid = op_valid_pipe_reg[TW_LAT-1];
  wire [4:0] read_index = op_index_pipe_reg[TW_LAT-1];
  wire [1:0] read_mode = op_mode_pipe_reg[TW_LAT-1];
  wire [2:0] read_loge = op_loge_pipe_reg[TW_LAT-1];
  wire       write_valid = op_valid_pipe_reg[WB_LAT-1];
  wire       write_last = op_last_pipe_reg[WB_LAT-1];
  wire [4:0] write_index = op_index_pipe_reg[WB_LAT-1];
  wire [1:0] write_mode = op_mode_pipe_reg[WB_LAT-1];
  wire [2:0] write_loge = op_loge_pipe_reg[WB_LAT-1];
  wire       write_buffer = op_buffer_pipe_reg[WB_LAT-1];

  assign ntt_active = (state_reg != ST_IDLE);
  assign ntt_fire   = read_valid;

  // --------------------------------------------------------------------------
  // Twiddles
  // --------------------------------------------------------------------------
  wire table_init = (state_reg == ST_CONST) && (c_recv_reg == CONST_WORDS[4:0]) && !kill_hit;
  wire twiddle_busy;
  wire [ROW_W-1:0] twiddle;
  wire [SEEDS*MW-1:0] seeds;

  genvar seed;
  generate
    for (seed = 0; seed < SEEDS; seed = seed + 1) begin : g_seed
      assign seeds[seed*MW+:MW] = seed_reg[seed];
    end
  endgenerate

  bxm_ntt_twiddle #(
      .LANES(LANES)
  ) u_twiddle (
      .clk         (clk),
      .rst         (rst),
      .p           (p_reg),
      .mu          (mu_reg),
      .ninv        (ninv_reg),
      .seeds       (seeds),
      .logn        (logn_reg),
      .init        (table_init),
      .enable      (running),
      .abort       (flushing),
      .issue       (issue),
      .issue_index (compute_op_reg),
      .issue_loge  (compute_loge),
      .issue_stage (compute_stage),
      .issue_stride(compute_stride),
      .issue_scale (compute_scale),
      .base_rounds (base_rounds),
      .table_done  (table_done),
      .busy        (twiddle_busy),
      .twiddle     (twiddle)
  );

  // Operand fetch, one cycle ahead of the butterfly
  wire fetch_valid = op_valid_pipe_reg[TW_LAT-2];
  wire [4:0] fetch_index = op_index_pipe_reg[TW_LAT-2];
  wire [1:0] fetch_mode = op_mode_pipe_reg[TW_LAT-2];
  wire [2:0] fetch_loge = op_loge_pipe_reg[TW_LAT-2];
  wire [4:0] fetch_half_row = half_row(fetch_index, fetch_loge);
  wire [4:0] fetch_row_a = (fetch_mode == MODE_CT) ? fetch_half_row :
                           (fetch_mode == MODE_GS) ? {fetch_index[3:0], 1'b0} : fetch_index;
  wire [4:0] fetch_row_b = fetch_row_a + ((fetch_mode == MODE_CT) ? row_step(fetch_loge) : 5'd1);

  // Result rows
  wire [4:0] write_half_row = half_row(write_index, write_loge);
  wire [4:0] write_row_a = (write_mode == MODE_GS) ? write_half_row :
                           (write_mode == MODE_CT) ? {write_index[3:0], 1'b0} : write_index;
  wire [4:0] write_row_b = write_row_a + ((write_mode == MODE_GS) ? row_step(write_loge) : 5'd1);

  wire [ROW_W-1:0] read_data_a;
  wire [ROW_W-1:0] read_data_b;
  wire [ROW_W-1:0] write_data_a;
  wire [ROW_W-1:0] write_data_b;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  bxm_ntt_lanes #(
      .LANES(LANES)
  ) u_lanes (
      .clk         (clk),
      .rst         (rst),
      .p           (p_reg),
      .mu          (mu_reg),
      .read_valid  (read_valid),
      .read_index  (read_index),
      .read_mode   (read_mode),
      .read_loge   (read_loge),
      .read_data_a (read_data_a),
      .read_data_b (read_data_b),
      .twiddle     (twiddle),
      .write_index (write_index),
      .write_mode  (write_mode),
      .write_loge  (write_loge),
      .write_row_a (write_row_a),
      .write_data_a(write_data_a),
      .write_data_b(write_data_b)
  );

  // --------------------------------------------------------------------------
  // Loaded rows
  // --------------------------------------------------------------------------
  wire             load_valid = tag_valid_reg[RD_LAT-1] && rd_valid;
  wire             load_red = tag_xform_reg[RD_LAT-1] && (xform_reg == XFORM_RED);
  wire             load_lift = tag_xform_reg[RD_LAT-1] && (xform_reg == XFORM_LIFT);
  wire [ROW_W-1:0] load_row;

  // Load transforms, one conditional subtract or the centred lift from t
  genvar load_lane;
  generate
    for (load_lane = 0; load_lane < LANES; load_lane = load_lane + 1) begin : g_load
      wire [MW-1:0] word = rd_data[load_lane*MW+:MW];
      wire [  MW:0] reduced = {1'b0, word} - {1'b0, p_reg};
      wire [MW-1:0] lifted = word + p_reg - {4'd0, plain_t_reg};
      wire          upper = ({word, 1'b0} > {5'd0, plain_t_reg});
      assign load_row[load_lane*MW+:MW] = (load_red && !reduced[MW]) ? reduced[MW-1:0] :
                                          (load_lift && upper) ? lifted : word;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Batch buffers
  // --------------------------------------------------------------------------
  bxm_ntt_buffer #(
      .LANES(LANES)
  ) u_buffer (
      .clk         (clk),
      .load_valid  (load_valid),
      .load_buffer (tag_buffer_reg[RD_LAT-1]),
      .load_row    (tag_row_reg[RD_LAT-1]),
      .load_logc   (tag_logc_reg[RD_LAT-1]),
      .load_data   (load_row),
      .store_valid (store_fetch),
      .store_buffer(port_batch_reg[0]),
      .store_copy  (port_copy),
      .store_row   (store_fetch_row),
      .store_logc  (port_logc),
      .store_data  (store_data),
      .read_valid  (fetch_valid),
      .read_two    (fetch_mode != MODE_SCALE),
      .read_buffer (op_buffer_pipe_reg[TW_LAT-2]),
      .read_copy   (op_copy_pipe_reg[TW_LAT-2]),
      .read_logc   (logc_of(fetch_loge)),
      .read_row_a  (fetch_row_a),
      .read_row_b  (fetch_row_b),
      .read_data_a (read_data_a),
      .read_data_b (read_data_b),
      .write_valid (write_valid && !flushing),
      .write_two   (write_mode != MODE_SCALE),
      .write_buffer(write_buffer),
      .write_copy  (!op_copy_pipe_reg[WB_LAT-1]),
      .write_logc  (logc_of(write_loge)),
      .write_row_a (write_row_a),
      .write_row_b (write_row_b),
      .write_data_a(write_data_a),
      .write_data_b(write_data_b)
  );

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  wire quiet = (tag_valid_reg == {RD_LAT{1'b0}}) && (op_valid_pipe_reg == {WB_LAT{1'b0}}) &&
               !twiddle_busy && (c_sent_reg == c_recv_reg) &&
               !hold_reg;
  reg done_reg;
  reg ack_reg;
  reg other_ack_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= ST_IDLE;
      c_sent_reg        <= 5'd0;
      c_recv_reg        <= 5'd0;
      load_next_reg     <= {KW{1'b0}};
      load_done_reg     <= {KW{1'b0}};
      compute_next_reg  <= {KW{1'b0}};
      compute_done_reg  <= {KW{1'b0}};
      store_next_reg    <= {KW{1'b0}};
      store_done_reg    <= {KW{1'b0}};
      port_busy_reg     <= 1'b0;
      port_store_reg    <= 1'b0;
      port_batch_reg    <= {KW{1'b0}};
      port_row_reg      <= 5'd0;
      hold_reg          <= 1'b0;
      store_kick_reg    <= 1'b0;
      store_have_reg    <= 1'b0;
      tag_valid_reg     <= {RD_LAT{1'b0}};
      tag_last_reg      <= {RD_LAT{1'b0}};
      tag_xform_reg     <= {RD_LAT{1'b0}};
      compute_busy_reg  <= 1'b0;
      compute_step_reg  <= 3'd0;
      compute_op_reg    <= 5'd0;
      op_valid_pipe_reg <= {WB_LAT{1'b0}};
      op_last_pipe_reg  <= {WB_LAT{1'b0}};
      done_reg          <= 1'b0;
      ack_reg           <= 1'b0;
      other_ack_reg     <= 1'b0;
    end else begin
      done_reg <= 1'b0;

      // Kill answers, one pulse each
      ack_reg  <= (flushing && quiet) || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!(flushing && quiet)) begin
        other_ack_reg <= 1'b0;
      end

      // Constants
      if (c_req_valid && c_req_ready) c_sent_reg <= c_sent_reg + 5'd1;
      if (c_rsp_valid) c_recv_reg <= c_recv_reg + 5'd1;

      // Read tags
      tag_valid_reg <= {tag_valid_reg[RD_LAT-2:0], grant && !port_store_reg};
      tag_last_reg  <= {tag_last_reg[RD_LAT-2:0], port_last};
      tag_xform_reg <= {tag_xform_reg[RD_LAT-2:0], !port_pass};
      if (tag_valid_reg[RD_LAT-1] && tag_last_reg[RD_LAT-1])
        load_done_reg <= load_done_reg + ONE_BATCH;

      // Port transfers
      hold_reg       <= req_valid && !req_ready;
      store_kick_reg <= 1'b0;
      if (store_fetch) begin
        store_have_reg <= 1'b1;
      end else if (grant) begin
        store_have_reg <= 1'b0;
      end
      if (grant) begin
        port_row_reg <= port_row_reg + 5'd1;
        if (port_last) begin
          port_busy_reg <= 1'b0;
          if (port_store_reg) store_done_reg <= store_done_reg + ONE_BATCH;
        end
      end else if (!port_busy_reg && running) begin
        if (store_ready) begin
          port_busy_reg  <= 1'b1;
          port_store_reg <= 1'b1;
          store_kick_reg <= 1'b1;
          port_batch_reg <= store_next_reg;
          port_row_reg   <= 5'd0;
          store_next_reg <= store_next_reg + ONE_BATCH;
        end else if (load_ready) begin
          port_busy_reg  <= 1'b1;
          port_store_reg <= 1'b0;
          port_batch_reg <= load_next_reg;
          port_row_reg   <= 5'd0;
          load_next_reg  <= load_next_reg + ONE_BATCH;
        end
      end

      // Compute issue
      op_valid_pipe_reg <= {op_valid_pipe_reg[WB_LAT-2:0], issue};
      op_last_pipe_reg  <= {op_last_pipe_reg[WB_LAT-2:0], issue_last};
      if (write_valid && write_last) compute_done_reg <= compute_done_reg + ONE_BATCH;
      if (compute_start) begin
        compute_busy_reg <= 1'b1;
        compute_step_reg <= 3'd0;
        compute_op_reg   <= 5'd0;
      end else if (issue) begin
        if (compute_op_reg != compute_op_last) begin
          compute_op_reg <= compute_op_reg + 5'd1;
        end else begin
          compute_op_reg <= 5'd0;
          if (compute_step_last) begin
            compute_busy_reg <= 1'b0;
            compute_next_reg <= compute_next_reg + ONE_BATCH;
          end else begin
            compute_step_reg <= compute_step_reg + 3'd1;
          end
        end
      end

      // Micro-op state
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg        <= ST_CONST;
            c_sent_reg       <= 5'd0;
            c_recv_reg       <= 5'd0;
            load_next_reg    <= {KW{1'b0}};
            load_done_reg    <= {KW{1'b0}};
            compute_next_reg <= {KW{1'b0}};
            compute_done_reg <= {KW{1'b0}};
            store_next_reg   <= {KW{1'b0}};
            store_done_reg   <= {KW{1'b0}};
          end
        end
        ST_CONST: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (c_recv_reg == CONST_WORDS[4:0]) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (store_done_reg == batches_reg) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default: begin
          compute_busy_reg <= 1'b0;
          if (!hold_reg) port_busy_reg <= 1'b0;
          if (quiet) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign uop_done = done_reg;
  assign kill_ack = ack_reg;

  // Fields and bits this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_W-1:42], uop[`BXM_UOP_SRC1], c_rsp_data[63:MW+5],
                     port_spad_row[15:10], port_group_linear[15:7]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
