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

  // A pass has up to N / 2^LOG_BUF batches. Batch sequence numbers only
  // need to tell apart the few batches between store and load.
  localparam integer BW = LOGN_MAX - LOG_BUF + 1;
  localparam integer SW = 4;
  localparam [BW-1:0] ONE_BATCH = 1;
  localparam [SW-1:0] ONE_SEQ = 1;
  localparam [SW-1:0] TWO_SEQ = 2;
  // Every pass has at least two batches and the load runs at most two
  // batches ahead of the store, so at most three passes are open
  localparam integer PASS_SLOTS = 4;

  // Progress of a held micro-op through its passes
  localparam [1:0] PASS_NONE = 2'd0;
  localparam [1:0] PASS_FIRST = 2'd1;
  localparam [1:0] PASS_BOTH = 2'd2;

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
  // Held micro-ops
  // --------------------------------------------------------------------------
  // Two micro-ops are held, each with its own constants and twiddle tables.
  // They retire in acceptance order, the older one at head_reg.
  reg  [    1:0] ctx_valid_reg;
  reg  [    1:0] ctx_job_reg;
  reg  [    1:0] ctx_inverse_reg;
  reg  [    1:0] ctx_const_reg;
  reg  [    1:0] ctx_first_stored_reg;
  reg  [    1:0] ctx_xform_reg                                               [0:1];
  reg  [    1:0] ctx_pass_reg                                                [0:1];
  reg  [LPW-1:0] ctx_src_reg                                                 [0:1];
  reg  [LPW-1:0] ctx_dst_reg                                                 [0:1];
  reg  [    1:0] ctx_logn_code_reg                                           [0:1];
  reg  [    3:0] ctx_logn_reg                                                [0:1];
  reg  [    2:0] ctx_slot_reg                                                [0:1];
  reg  [    4:0] ctx_mi_reg                                                  [0:1];
  reg  [ BW-1:0] ctx_batches_reg                                             [0:1];
  reg            head_reg;
  reg            tail_reg;
  reg            flush_reg;


  wire [    3:0] uop_op = uop[`BXM_UOP_OP];
  wire [    3:0] uop_logn = 4'd12 + {2'b00, uop[`BXM_UOP_LOGN]};
  wire           held_any = |ctx_valid_reg;
  wire           held_job = ctx_job_reg[head_reg];
  wire           accept = uop_valid && uop_ready;
  wire           kill_hit = kill_valid && held_any && (kill_job == held_job);

  // Both held micro-ops belong to one job, so a kill drops everything held
  assign uop_ready = !rst && !ctx_valid_reg[tail_reg] && !flush_reg && !kill_valid &&
                     (!held_any || (uop[`BXM_UOP_JOB] == held_job));

  always @(posedge clk) begin
    if (accept) begin
      ctx_job_reg[tail_reg] <= uop[`BXM_UOP_JOB];
      ctx_inverse_reg[tail_reg] <= (uop_op == `BXM_NTT_INV);
      ctx_xform_reg[tail_reg]     <= (uop_op == `BXM_NTT_FWD_RED) ? XFORM_RED :
                                     (uop_op == `BXM_NTT_FWD_LIFT) ? XFORM_LIFT : XFORM_NONE;
      ctx_src_reg[tail_reg] <= uop[`BXM_UOP_SRC0];
      ctx_dst_reg[tail_reg] <= uop[`BXM_UOP_DST];
      ctx_logn_code_reg[tail_reg] <= uop[`BXM_UOP_LOGN];
      ctx_logn_reg[tail_reg] <= uop_logn;
      ctx_slot_reg[tail_reg] <= uop[`BXM_UOP_SLOT];
      ctx_mi_reg[tail_reg] <= uop[`BXM_UOP_MI];
      ctx_batches_reg[tail_reg] <= ONE_BATCH << (uop_logn - LOG_BUF[3:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Constant prefetch
  // --------------------------------------------------------------------------
  // Constants are read for each micro-op in acceptance order, while the
  // other micro-op runs
  wire                  const_loaded;
  wire                  const_ctx;
  wire                  const_idle;
  wire [      2*MW-1:0] p_flat;
  wire [      2*MW+9:0] mu_flat;
  wire [      2*MW-1:0] ninv_flat;
  wire [          63:0] plain_t_flat;
  wire [2*SEEDS*MW-1:0] seed_flat;

  bxm_ntt_const u_const (
      .clk        (clk),
      .rst        (rst),
      .wanted     (ctx_valid_reg & ~ctx_const_reg),
      .head       (head_reg),
      .abort      (flush_reg),
      .mi         ({ctx_mi_reg[1], ctx_mi_reg[0]}),
      .inverse    (ctx_inverse_reg),
      .slot       ({ctx_slot_reg[1], ctx_slot_reg[0]}),
      .loaded     (const_loaded),
      .loaded_ctx (const_ctx),
      .idle       (const_idle),
      .c_req_valid(c_req_valid),
      .c_req_ready(c_req_ready),
      .c_req_addr (c_req_addr),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data),
      .p          (p_flat),
      .mu         (mu_flat),
      .ninv       (ninv_flat),
      .plain_t    (plain_t_flat),
      .seeds      (seed_flat)
  );

  wire [MW-1:0] p_value[0:1];
  wire [MW+4:0] mu_value[0:1];
  wire [MW-1:0] ninv_value[0:1];
  wire [31:0] plain_t_value[0:1];
  wire [1:0] table_init = {2{const_loaded && !kill_hit}} & {const_ctx, !const_ctx};

  // --------------------------------------------------------------------------
  // Pass order
  // --------------------------------------------------------------------------
  // Every pass is a run of batches that go through load, compute and store,
  // alternating between two buffers. The first pass of the younger micro-op
  // is placed between the two passes of the older one, so the second pass
  // does not wait for the first one to drain. With nothing in between, a
  // second pass loads only after every store of its first pass.
  reg [1:0] push_ptr_reg;
  reg [1:0] compute_ptr_reg;
  reg [1:0] store_ptr_reg;
  reg [PASS_SLOTS-1:0] pass_ctx_reg;
  reg [PASS_SLOTS-1:0] pass_second_reg;
  reg last_push_ctx_reg;

  wire older = head_reg;
  wire younger = !head_reg;
  wire [1:0] ctx_loadable = ctx_valid_reg & (ctx_const_reg | {ctx_xform_reg[1] == XFORM_NONE,
                                                               ctx_xform_reg[0] == XFORM_NONE});
  wire [1:0] ctx_second_ok = ctx_first_stored_reg | {last_push_ctx_reg != 1'b1, last_push_ctx_reg != 1'b0};
  wire [1:0] older_pass = ctx_pass_reg[older];
  wire [1:0] younger_pass = ctx_pass_reg[younger];

  reg pick_valid;
  reg pick_ctx;
  reg pick_second;

  always @(*) begin
    pick_valid  = 1'b0;
    pick_ctx    = older;
    pick_second = 1'b0;
    if (ctx_valid_reg[older]) begin
      if ((older_pass == PASS_FIRST) && ctx_loadable[younger] && (younger_pass == PASS_NONE)) begin
        pick_valid = 1'b1;
        pick_ctx   = younger;
      end else if (older_pass == PASS_NONE) begin
        pick_valid = ctx_loadable[older];
      end else if (older_pass == PASS_FIRST) begin
        pick_valid  = ctx_second_ok[older];
        pick_second = 1'b1;
      end else if (younger_pass == PASS_NONE) begin
        pick_valid = ctx_loadable[younger];
        pick_ctx   = younger;
      end else if (younger_pass == PASS_FIRST) begin
        pick_valid  = ctx_valid_reg[younger] && ctx_second_ok[younger];
        pick_ctx    = younger;
        pick_second = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Batch bookkeeping
  // --------------------------------------------------------------------------
  reg load_open_reg;
  reg load_ctx_reg;
  reg load_second_reg;
  reg [BW-1:0] load_batch_reg;
  reg [SW-1:0] load_seq_reg;
  reg [SW-1:0] load_done_reg;
  reg [SW-1:0] compute_seq_reg;
  reg [SW-1:0] compute_done_reg;
  reg [SW-1:0] store_seq_reg;
  reg [SW-1:0] store_done_reg;
  reg [BW-1:0] compute_batch_reg;
  reg [BW-1:0] store_batch_reg;

  wire pass_push = !load_open_reg && !flush_reg && pick_valid;
  wire [SW-1:0] load_ahead = load_seq_reg - store_done_reg;
  wire load_ready = load_open_reg && (load_ahead < TWO_SEQ);
  wire load_last = (load_batch_reg == ctx_batches_reg[load_ctx_reg] - ONE_BATCH);
  wire store_ready = (store_seq_reg != compute_done_reg);
  wire store_ctx = pass_ctx_reg[store_ptr_reg];
  wire store_second = pass_second_reg[store_ptr_reg];
  wire store_last = (store_batch_reg == ctx_batches_reg[store_ctx] - ONE_BATCH);

  // --------------------------------------------------------------------------
  // Scratchpad port
  // --------------------------------------------------------------------------
  reg port_busy_reg;
  reg port_store_reg;
  reg port_ctx_reg;
  reg port_second_reg;
  reg port_buffer_reg;
  reg port_pass_last_reg;
  reg [BW-1:0] port_batch_reg;
  reg [4:0] port_row_reg;
  reg hold_reg;

  wire port_inverse = ctx_inverse_reg[port_ctx_reg];
  wire [3:0] port_logn = ctx_logn_reg[port_ctx_reg];
  wire port_stride = port_inverse ? port_second_reg : !port_second_reg;
  wire [2:0] port_loge = group_log(port_stride, port_logn);
  wire [2:0] port_rows_log = port_loge - LOG_LANES[2:0];
  wire [5:0] port_groups_log = LOG_BUF[5:0] - {3'd0, port_loge};
  wire [3:0] port_brv_bits = port_logn - {1'b0, port_loge};

  // Contiguous groups go in bit-reversed order so the group scales step by one
  wire [         15:0] port_group_linear = ({{(16 - BW) {1'b0}}, port_batch_reg} << port_groups_log) +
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
  wire [         15:0] port_spad_row = port_stride ?
                                       ({{(16 - BW) {1'b0}}, port_batch_reg} << 5) + {11'd0, port_row_reg} :
                                       ({9'd0, port_group_brv} << port_rows_log) + port_row_in_group;
  wire [1:0] port_logc = logc_of(port_loge);
  wire port_copy = port_loge[0] ^ (port_inverse && port_stride);

  // Store rows are read from the buffer one cycle ahead of their request
  reg store_kick_reg;
  reg store_have_reg;
  wire grant;
  wire port_last;
  wire store_fetch = port_store_reg && (store_kick_reg || (grant && !port_last));
  wire [4:0] store_fetch_row = store_kick_reg ? port_row_reg : port_row_reg + 5'd1;
  wire [ROW_W-1:0] store_data;

  assign req_valid = port_busy_reg && (!port_store_reg || store_have_reg) && (!flush_reg || hold_reg);
  assign req_write = port_store_reg;
  assign req_mode = port_stride ? `BXM_SPAD_STRIDE : `BXM_SPAD_ROW;
  assign req_job = ctx_job_reg[port_ctx_reg];
  assign req_lp    = (port_store_reg || port_second_reg) ? ctx_dst_reg[port_ctx_reg] :
                                                           ctx_src_reg[port_ctx_reg];
  assign req_row = port_spad_row[9:0];
  assign req_logn = ctx_logn_code_reg[port_ctx_reg];
  assign req_wdata = store_data;
  assign grant = req_valid && req_ready;
  assign port_last = (port_row_reg == BUF_ROWS[4:0] - 5'd1);

  wire port_start_store = !port_busy_reg && !flush_reg && store_ready;
  wire port_start_load = !port_busy_reg && !flush_reg && !store_ready && load_ready;

  // Read tags, one per read in flight
  reg [RD_LAT-1:0] tag_valid_reg;
  reg [RD_LAT-1:0] tag_last_reg;
  reg [RD_LAT-1:0] tag_first_reg;
  reg [RD_LAT-1:0] tag_ctx_reg;
  reg [4:0] tag_row_reg[0:RD_LAT-1];
  reg [1:0] tag_logc_reg[0:RD_LAT-1];
  reg [RD_LAT-1:0] tag_buffer_reg;
  integer tag;

  always @(posedge clk) begin
    tag_row_reg[0]  <= port_row_reg;
    tag_logc_reg[0] <= port_logc;
    tag_buffer_reg  <= {tag_buffer_reg[RD_LAT-2:0], port_buffer_reg};
    tag_ctx_reg     <= {tag_ctx_reg[RD_LAT-2:0], port_ctx_reg};
    for (tag = 1; tag < RD_LAT; tag = tag + 1) begin
      tag_row_reg[tag]  <= tag_row_reg[tag-1];
      tag_logc_reg[tag] <= tag_logc_reg[tag-1];
    end
  end

  // --------------------------------------------------------------------------
  // Compute sequencer
  // --------------------------------------------------------------------------
  wire [2:0] base_rounds[0:1];
  wire [1:0] table_done;
  wire [1:0] table_busy;

  reg compute_busy_reg;
  reg [2:0] compute_step_reg;
  reg [4:0] compute_op_reg;
  reg [MW-1:0] lane_p_reg;
  reg [MW+4:0] lane_mu_reg;

  reg compute_ctx_reg;
  reg compute_second_reg;

  // The batch about to start is looked up in the pass list, the running
  // one is held in registers to keep the list off the twiddle path
  wire next_ctx = pass_ctx_reg[compute_ptr_reg];
  wire next_second = pass_second_reg[compute_ptr_reg];
  wire next_stride = ctx_inverse_reg[next_ctx] ? next_second : !next_second;
  wire compute_inverse = ctx_inverse_reg[compute_ctx_reg];
  wire [3:0] compute_logn = ctx_logn_reg[compute_ctx_reg];
  wire compute_batch_last = (compute_batch_reg == ctx_batches_reg[compute_ctx_reg] - ONE_BATCH);
  wire compute_stride = compute_inverse ? compute_second_reg : !compute_second_reg;
  wire [2:0] compute_loge = group_log(compute_stride, compute_logn);
  wire compute_scale = compute_inverse && compute_stride && (compute_step_reg == compute_loge);
  wire [2:0] compute_stage = compute_inverse ? compute_loge - 3'd1 - compute_step_reg : compute_step_reg;
  wire [4:0] compute_op_last = compute_scale ? 5'd31 : 5'd15;
  wire compute_step_last = compute_inverse && compute_stride ? compute_scale :
                           (compute_step_reg == compute_loge - 3'd1);
  // The forward stride pass starts while the base table is still being built
  wire stage_ready = !compute_stride || compute_scale || (compute_stage <= base_rounds[compute_ctx_reg]);
  wire issue = compute_busy_reg && !flush_reg && stage_ready;
  wire issue_last = issue && compute_step_last && (compute_op_reg == compute_op_last);
  wire [1:0] issue_mode = compute_scale ? MODE_SCALE : compute_inverse ? MODE_GS : MODE_CT;

  // Lanes take p and mu from lane_p_reg, so a batch of another modulus waits
  // until the butterflies are empty
  reg [WB_LAT-1:0] op_valid_pipe_reg;
  wire lanes_empty = (op_valid_pipe_reg == {WB_LAT{1'b0}});
  wire same_modulus = (p_value[next_ctx] == lane_p_reg) && (mu_value[next_ctx] == lane_mu_reg);
  wire compute_start = !compute_busy_reg && !flush_reg && (compute_seq_reg != load_done_reg) &&
                       ctx_const_reg[next_ctx] && (next_stride || table_done[next_ctx]) &&
                       (lanes_empty || same_modulus);

  // Operation pipeline: twiddle multiply, then butterfly, then write-back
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
    op_buffer_pipe_reg[0] <= compute_seq_reg[0];
    op_copy_pipe_reg[0]   <= compute_step_reg[0];
    for (op_stage = 1; op_stage < WB_LAT; op_stage = op_stage + 1) begin
      op_index_pipe_reg[op_stage]  <= op_index_pipe_reg[op_stage-1];
      op_mode_pipe_reg[op_stage]   <= op_mode_pipe_reg[op_stage-1];
      op_loge_pipe_reg[op_stage]   <= op_loge_pipe_reg[op_stage-1];
      op_buffer_pipe_reg[op_stage] <= op_buffer_pipe_reg[op_stage-1];
      op_copy_pipe_reg[op_stage]   <= op_copy_pipe_reg[op_stage-1];
    end
  end

  always @(posedge clk) begin
    if (compute_start) begin
      lane_p_reg  <= p_value[next_ctx];
      lane_mu_reg <= mu_value[next_ctx];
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

  assign ntt_active = held_any || flush_reg;
  assign ntt_fire   = read_valid;

  // --------------------------------------------------------------------------
  // Twiddle tables, one set per held micro-op
  // --------------------------------------------------------------------------
  wire [64*MW-1:0] table_base[0:1];
  wire [MW-1:0] table_group_low[0:1];
  wire [MW-1:0] table_group_high[0:1];
  wire [SEEDS*MW-1:0] seeds[0:1];

  genvar entry;
  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_table
      assign seeds[entry]         = seed_flat[entry*SEEDS*MW+:SEEDS*MW];
      assign p_value[entry]       = p_flat[entry*MW+:MW];
      assign mu_value[entry]      = mu_flat[entry*(MW+5)+:MW+5];
      assign ninv_value[entry]    = ninv_flat[entry*MW+:MW];
      assign plain_t_value[entry] = plain_t_flat[entry*32+:32];

      bxm_ntt_table #(
          .LANES(LANES)
      ) u_table (
          .clk             (clk),
          .rst             (rst),
          .p               (p_value[entry]),
          .mu              (mu_value[entry]),
          .seeds           (seeds[entry]),
          .logn            (ctx_logn_reg[entry]),
          .init            (table_init[entry]),
          .abort           (flush_reg),
          .base_rounds     (base_rounds[entry]),
          .table_done      (table_done[entry]),
          .busy            (table_busy[entry]),
          .issue           (issue && (compute_ctx_reg == entry)),
          .issue_index     (compute_op_reg),
          .issue_loge      (compute_loge),
          .issue_stage     (compute_stage),
          .issue_stride    (compute_stride),
          .issue_scale     (compute_scale),
          .base_table      (table_base[entry]),
          .group_scale_low (table_group_low[entry]),
          .group_scale_high(table_group_high[entry])
      );
    end
  endgenerate

  wire [ROW_W-1:0] twiddle;

  bxm_ntt_twiddle #(
      .LANES(LANES)
  ) u_twiddle (
      .clk             (clk),
      .rst             (rst),
      .p               (lane_p_reg),
      .mu              (lane_mu_reg),
      .ninv            (ninv_value[compute_ctx_reg]),
      .seeds           (seeds[compute_ctx_reg]),
      .logn            (compute_logn),
      .base_table      (table_base[compute_ctx_reg]),
      .group_scale_low (table_group_low[compute_ctx_reg]),
      .group_scale_high(table_group_high[compute_ctx_reg]),
      .issue_index     (compute_op_reg),
      .issue_loge      (compute_loge),
      .issue_stage     (compute_stage),
      .issue_stride    (compute_stride),
      .issue_scale     (compute_scale),
      .twiddle         (twiddle)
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
      .p           (lane_p_reg),
      .mu          (lane_mu_reg),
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
  wire             load_ctx = tag_ctx_reg[RD_LAT-1];
  wire             load_valid = tag_valid_reg[RD_LAT-1] && rd_valid;
  wire             load_red = tag_first_reg[RD_LAT-1] && (ctx_xform_reg[load_ctx] == XFORM_RED);
  wire             load_lift = tag_first_reg[RD_LAT-1] && (ctx_xform_reg[load_ctx] == XFORM_LIFT);
  wire [   MW-1:0] load_p = p_value[load_ctx];
  wire [     31:0] load_t = plain_t_value[load_ctx];
  wire [ROW_W-1:0] load_row;

  // Load transforms, one conditional subtract or the centred lift from t
  genvar load_lane;
  generate
    for (load_lane = 0; load_lane < LANES; load_lane = load_lane + 1) begin : g_load
      wire [MW-1:0] word = rd_data[load_lane*MW+:MW];
      wire [  MW:0] reduced = {1'b0, word} - {1'b0, load_p};
      wire [MW-1:0] lifted = word + load_p - {4'd0, load_t};
      wire          upper = ({word, 1'b0} > {5'd0, load_t});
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
      .store_buffer(port_buffer_reg),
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
      .write_valid (write_valid && !flush_reg),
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
  wire quiet = (tag_valid_reg == {RD_LAT{1'b0}}) && lanes_empty && (table_busy == 2'b00) &&
               const_idle && !hold_reg;
  wire store_finish = grant && port_last && port_store_reg;
  wire retire = store_finish && port_pass_last_reg && port_second_reg;
  reg done_reg;
  reg ack_reg;
  reg other_ack_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctx_valid_reg        <= 2'b00;
      ctx_const_reg        <= 2'b00;
      ctx_first_stored_reg <= 2'b00;
      ctx_pass_reg[0]      <= PASS_NONE;
      ctx_pass_reg[1]      <= PASS_NONE;
      head_reg             <= 1'b0;
      tail_reg             <= 1'b0;
      flush_reg            <= 1'b0;
      push_ptr_reg         <= 2'd0;
      compute_ptr_reg      <= 2'd0;
      store_ptr_reg        <= 2'd0;
      last_push_ctx_reg    <= 1'b0;
      load_open_reg        <= 1'b0;
      load_ctx_reg         <= 1'b0;
      load_second_reg      <= 1'b0;
      load_batch_reg       <= {BW{1'b0}};
      load_seq_reg         <= {SW{1'b0}};
      load_done_reg        <= {SW{1'b0}};
      compute_seq_reg      <= {SW{1'b0}};
      compute_done_reg     <= {SW{1'b0}};
      store_seq_reg        <= {SW{1'b0}};
      store_done_reg       <= {SW{1'b0}};
      compute_batch_reg    <= {BW{1'b0}};
      store_batch_reg      <= {BW{1'b0}};
      port_busy_reg        <= 1'b0;
      port_store_reg       <= 1'b0;
      port_ctx_reg         <= 1'b0;
      port_second_reg      <= 1'b0;
      port_buffer_reg      <= 1'b0;
      port_pass_last_reg   <= 1'b0;
      port_batch_reg       <= {BW{1'b0}};
      port_row_reg         <= 5'd0;
      hold_reg             <= 1'b0;
      store_kick_reg       <= 1'b0;
      store_have_reg       <= 1'b0;
      tag_valid_reg        <= {RD_LAT{1'b0}};
      tag_last_reg         <= {RD_LAT{1'b0}};
      tag_first_reg        <= {RD_LAT{1'b0}};
      compute_busy_reg     <= 1'b0;
      compute_ctx_reg      <= 1'b0;
      compute_second_reg   <= 1'b0;
      compute_step_reg     <= 3'd0;
      compute_op_reg       <= 5'd0;
      op_valid_pipe_reg    <= {WB_LAT{1'b0}};
      op_last_pipe_reg     <= {WB_LAT{1'b0}};
      done_reg             <= 1'b0;
      ack_reg              <= 1'b0;
      other_ack_reg        <= 1'b0;
    end else begin
      done_reg <= retire;

      // Kill answers, one pulse each
      ack_reg  <= (flush_reg && quiet) || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!(flush_reg && quiet)) begin
        other_ack_reg <= 1'b0;
      end

      // Held micro-ops
      if (accept) begin
        ctx_valid_reg[tail_reg]        <= 1'b1;
        ctx_const_reg[tail_reg]        <= 1'b0;
        ctx_first_stored_reg[tail_reg] <= 1'b0;
        ctx_pass_reg[tail_reg]         <= PASS_NONE;
        tail_reg                       <= !tail_reg;
      end
      if (retire) begin
        ctx_valid_reg[port_ctx_reg] <= 1'b0;
        head_reg                    <= !head_reg;
      end
      if (store_finish && port_pass_last_reg && !port_second_reg) begin
        ctx_first_stored_reg[port_ctx_reg] <= 1'b1;
      end

      // Constants
      if (const_loaded) ctx_const_reg[const_ctx] <= 1'b1;

      // Pass order
      if (pass_push) begin
        pass_ctx_reg[push_ptr_reg]    <= pick_ctx;
        pass_second_reg[push_ptr_reg] <= pick_second;
        push_ptr_reg                  <= push_ptr_reg + 2'd1;
        last_push_ctx_reg             <= pick_ctx;
        ctx_pass_reg[pick_ctx]        <= pick_second ? PASS_BOTH : PASS_FIRST;
        load_open_reg                 <= 1'b1;
        load_ctx_reg                  <= pick_ctx;
        load_second_reg               <= pick_second;
        load_batch_reg                <= {BW{1'b0}};
      end

      // Read tags
      tag_valid_reg <= {tag_valid_reg[RD_LAT-2:0], grant && !port_store_reg};
      tag_last_reg  <= {tag_last_reg[RD_LAT-2:0], port_last};
      tag_first_reg <= {tag_first_reg[RD_LAT-2:0], !port_second_reg};
      if (tag_valid_reg[RD_LAT-1] && tag_last_reg[RD_LAT-1])
        load_done_reg <= load_done_reg + ONE_SEQ;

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
          if (port_store_reg) store_done_reg <= store_done_reg + ONE_SEQ;
        end
      end else if (port_start_store) begin
        port_busy_reg      <= 1'b1;
        port_store_reg     <= 1'b1;
        store_kick_reg     <= 1'b1;
        port_ctx_reg       <= store_ctx;
        port_second_reg    <= store_second;
        port_buffer_reg    <= store_seq_reg[0];
        port_pass_last_reg <= store_last;
        port_batch_reg     <= store_batch_reg;
        port_row_reg       <= 5'd0;
        store_seq_reg      <= store_seq_reg + ONE_SEQ;
        store_batch_reg    <= store_last ? {BW{1'b0}} : store_batch_reg + ONE_BATCH;
        if (store_last) store_ptr_reg <= store_ptr_reg + 2'd1;
      end else if (port_start_load) begin
        port_busy_reg      <= 1'b1;
        port_store_reg     <= 1'b0;
        port_ctx_reg       <= load_ctx_reg;
        port_second_reg    <= load_second_reg;
        port_buffer_reg    <= load_seq_reg[0];
        port_pass_last_reg <= load_last;
        port_batch_reg     <= load_batch_reg;
        port_row_reg       <= 5'd0;
        load_seq_reg       <= load_seq_reg + ONE_SEQ;
        load_batch_reg     <= load_batch_reg + ONE_BATCH;
        if (load_last) load_open_reg <= 1'b0;
      end

      // Compute issue
      op_valid_pipe_reg <= {op_valid_pipe_reg[WB_LAT-2:0], issue};
      op_last_pipe_reg  <= {op_last_pipe_reg[WB_LAT-2:0], issue_last};
      if (write_valid && write_last) compute_done_reg <= compute_done_reg + ONE_SEQ;
      if (compute_start) begin
        compute_busy_reg   <= 1'b1;
        compute_ctx_reg    <= next_ctx;
        compute_second_reg <= next_second;
        compute_step_reg <= 3'd0;
        compute_op_reg   <= 5'd0;
      end else if (issue) begin
        if (compute_op_reg != compute_op_last) begin
          compute_op_reg <= compute_op_reg + 5'd1;
        end else begin
          compute_op_reg <= 5'd0;
          if (compute_step_last) begin
            compute_busy_reg  <= 1'b0;
            compute_seq_reg   <= compute_seq_reg + ONE_SEQ;
            compute_batch_reg <= compute_batch_last ? {BW{1'b0}} : compute_batch_reg + ONE_BATCH;
            if (compute_batch_last) compute_ptr_reg <= compute_ptr_reg + 2'd1;
          end else begin
            compute_step_reg <= compute_step_reg + 3'd1;
          end
        end
      end

      // Kill: stop at the row boundary, drain, then drop everything held
      if (kill_hit) flush_reg <= 1'b1;
      if (flush_reg) begin
        compute_busy_reg <= 1'b0;
        if (!hold_reg) port_busy_reg <= 1'b0;
        if (quiet) begin
          flush_reg            <= 1'b0;
          ctx_valid_reg        <= 2'b00;
          ctx_const_reg        <= 2'b00;
          ctx_first_stored_reg <= 2'b00;
          ctx_pass_reg[0]      <= PASS_NONE;
          ctx_pass_reg[1]      <= PASS_NONE;
          head_reg             <= 1'b0;
          tail_reg             <= 1'b0;
          push_ptr_reg         <= 2'd0;
          compute_ptr_reg      <= 2'd0;
          store_ptr_reg        <= 2'd0;
          load_open_reg        <= 1'b0;
          load_seq_reg         <= {SW{1'b0}};
          load_done_reg        <= {SW{1'b0}};
          compute_seq_reg      <= {SW{1'b0}};
          compute_done_reg     <= {SW{1'b0}};
          store_seq_reg        <= {SW{1'b0}};
          store_done_reg       <= {SW{1'b0}};
          compute_batch_reg    <= {BW{1'b0}};
          store_batch_reg      <= {BW{1'b0}};
        end
      end
    end
  end

  assign uop_done = done_reg;
  assign kill_ack = ack_reg;

  // Fields and bits this unit leaves unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_W-1:42], uop[`BXM_UOP_SRC1],
                     port_spad_row[15:10], port_group_linear[15:7]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
