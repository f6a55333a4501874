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
  localparam integer MUW = MW + 5;
  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer LOG_BEAT = LOG_LANES + 1;
  localparam integer LOG_BUF = LOG_BEAT + 4;
  localparam integer SEEDS = 14;

  // A pass has up to N / 2^LOG_BUF batches. Batch sequence numbers only
  // need to tell apart the few batches between store and load.
  localparam integer BW = LOGN_MAX - LOG_BUF + 1;
  localparam integer SW = 4;
  localparam [BW-1:0] ONE_BATCH = 1;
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

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  // Every micro-op is taken into this register first, so uop_ready comes
  // from a register and the job check runs on the held copy. A micro-op of
  // the killed job is dropped here, even if it arrives with the kill.
  reg            in_empty_reg;
  reg            in_job_reg;
  reg            in_inverse_reg;
  reg  [    1:0] in_xform_reg;
  reg  [LPW-1:0] in_src_reg;
  reg  [LPW-1:0] in_dst_reg;
  reg  [    1:0] in_logn_code_reg;
  reg  [    2:0] in_slot_reg;
  reg  [    4:0] in_mi_reg;
  reg  [ BW-1:0] in_batches_reg;

  wire [    3:0] uop_op = uop[`BXM_UOP_OP];
  wire [    3:0] uop_logn = 4'd12 + {2'b00, uop[`BXM_UOP_LOGN]};
  wire           accept = uop_valid && uop_ready;
  wire           accept_killed = kill_valid && (kill_job == uop[`BXM_UOP_JOB]);
  wire           in_killed = kill_valid && (kill_job == in_job_reg);

  assign uop_ready = !rst && in_empty_reg;

  wire [1:0] uop_xform = (uop_op == `BXM_NTT_FWD_RED) ? XFORM_RED :
                         (uop_op == `BXM_NTT_FWD_LIFT) ? XFORM_LIFT : XFORM_NONE;

  always @(posedge clk) begin
    if (accept) begin
      in_job_reg       <= uop[`BXM_UOP_JOB];
      in_inverse_reg   <= (uop_op == `BXM_NTT_INV);
      in_xform_reg     <= uop_xform;
      in_src_reg       <= uop[`BXM_UOP_SRC0];
      in_dst_reg       <= uop[`BXM_UOP_DST];
      in_logn_code_reg <= uop[`BXM_UOP_LOGN];
      in_slot_reg      <= uop[`BXM_UOP_SLOT];
      in_mi_reg        <= uop[`BXM_UOP_MI];
      in_batches_reg   <= ONE_BATCH << (uop_logn - LOG_BUF[3:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Held micro-ops
  // --------------------------------------------------------------------------
  // Two micro-ops are held, each with its own constants and twiddle tables.
  // They retire in acceptance order, the older one at head_reg.
  reg  [    1:0] ctx_valid_reg;
  reg  [    1:0] ctx_job_reg;
  reg  [    1:0] ctx_inverse_reg;
  reg  [    1:0] ctx_const_reg;
  reg  [    1:0] ctx_load_words_reg;
  reg  [    1:0] ctx_first_storing_reg;
  reg  [    1:0] ctx_xform_reg                                               [0:1];
  reg  [    1:0] ctx_pass_reg                                                [0:1];
  reg  [LPW-1:0] ctx_src_reg                                                 [0:1];
  reg  [LPW-1:0] ctx_dst_reg                                                 [0:1];
  reg  [    1:0] ctx_logn_code_reg                                           [0:1];
  reg  [    2:0] ctx_slot_reg                                                [0:1];
  reg  [    4:0] ctx_mi_reg                                                  [0:1];
  reg  [ BW-1:0] ctx_batches_reg                                             [0:1];
  reg            head_reg;
  reg            tail_reg;
  reg            flush_reg;

  wire           held_any = |ctx_valid_reg;
  wire           held_job = ctx_job_reg[head_reg];
  wire           kill_hit = kill_valid && held_any && (kill_job == held_job);

  // log2 N is 12 plus its code, so its upper bits are constant
  wire [    3:0] ctx_logn                                                    [0:1];

  assign ctx_logn[0] = {2'b11, ctx_logn_code_reg[0]};
  assign ctx_logn[1] = {2'b11, ctx_logn_code_reg[1]};

  // Both held micro-ops belong to one job, so a kill drops everything held
  wire move = !in_empty_reg && !in_killed && !ctx_valid_reg[tail_reg] && !flush_reg &&
              (!held_any || (in_job_reg == held_job));

  always @(posedge clk) begin
    if (move) begin
      ctx_job_reg[tail_reg]       <= in_job_reg;
      ctx_inverse_reg[tail_reg]   <= in_inverse_reg;
      ctx_xform_reg[tail_reg]     <= in_xform_reg;
      ctx_src_reg[tail_reg]       <= in_src_reg;
      ctx_dst_reg[tail_reg]       <= in_dst_reg;
      ctx_logn_code_reg[tail_reg] <= in_logn_code_reg;
      ctx_slot_reg[tail_reg]      <= in_slot_reg;
      ctx_mi_reg[tail_reg]        <= in_mi_reg;
      ctx_batches_reg[tail_reg]   <= in_batches_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Constant prefetch
  // --------------------------------------------------------------------------
  // Constants are read for each micro-op in acceptance order, while the
  // other micro-op runs
  reg  [           1:0] table_init_reg;
  wire                  const_loaded;
  wire                  const_ctx;
  wire                  const_load_words;
  wire                  const_idle;
  wire [      2*MW-1:0] p_flat;
  wire [      2*MW+9:0] mu_flat;
  wire [      2*MW-1:0] ninv_flat;
  wire [          63:0] plain_t_flat;
  wire [2*SEEDS*MW-1:0] seed_flat;

  bxm_ntt_const u_const (
      .clk        (clk),
      .rst        (rst),
      .wanted     (ctx_valid_reg & ~ctx_const_reg & ~table_init_reg),
      .head       (head_reg),
      .abort      (flush_reg),
      .mi         ({ctx_mi_reg[1], ctx_mi_reg[0]}),
      .inverse    (ctx_inverse_reg),
      .slot       ({ctx_slot_reg[1], ctx_slot_reg[0]}),
      .loaded     (const_loaded),
      .loaded_ctx (const_ctx),
      .load_words (const_load_words),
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

  // The table start goes out from a register. The micro-op counts as
  // loaded only from the cycle its table has taken the start, so the
  // sequencer never sees the done flags of the table's previous build.
  always @(posedge clk) begin
    if (rst) begin
      table_init_reg <= 2'b00;
    end else begin
      table_init_reg <= {2{const_loaded && !kill_hit}} & {const_ctx, !const_ctx};
    end
  end

  // --------------------------------------------------------------------------
  // Pass order
  // --------------------------------------------------------------------------
  // Every pass is a run of batches that go through load, compute and store,
  // alternating between two buffers. The first pass of the younger micro-op
  // is placed between the two passes of the older one, so the second pass
  // does not wait for the first one to drain. With nothing in between, a
  // second pass loads only after every store of its first pass.
  //
  // An inverse transform starts with the contiguous pass, which needs its
  // complete twiddle tables. Its first pass is held back until its tables
  // are near complete, and a younger first pass that can run goes
  // ahead of it meanwhile. The younger first pass likewise waits behind the
  // older second pass until its tables are near. Second passes keep
  // acceptance order, so micro-ops still retire in order.
  reg [1:0] push_ptr_reg;
  reg [PASS_SLOTS-1:0] pass_ctx_reg;
  reg [PASS_SLOTS-1:0] pass_second_reg;
  reg last_push_ctx_reg;

  wire older = head_reg;
  wire younger = !head_reg;
  // A load transform needs only p and t, which are fetched first
  wire [1:0] ctx_loadable = ctx_valid_reg & (ctx_load_words_reg |
                                             {ctx_xform_reg[1] == XFORM_NONE,
                                              ctx_xform_reg[0] == XFORM_NONE});
  wire [1:0] ctx_second_ok = ctx_first_storing_reg | {last_push_ctx_reg != 1'b1, last_push_ctx_reg != 1'b0};
  wire [1:0] table_near;
  wire [1:0] ctx_first_ready = ctx_loadable & (~ctx_inverse_reg | (ctx_const_reg & table_near));
  wire [1:0] older_pass = ctx_pass_reg[older];
  wire [1:0] younger_pass = ctx_pass_reg[younger];
  wire younger_fresh = !ctx_valid_reg[younger] || (younger_pass == PASS_NONE);

  wire load_open;
  reg pick_valid;
  reg pick_ctx;
  reg pick_second;

  always @(*) begin
    pick_valid  = 1'b0;
    pick_ctx    = older;
    pick_second = 1'b0;
    if (ctx_valid_reg[older]) begin
      if ((older_pass == PASS_FIRST) && ctx_loadable[younger] && (younger_pass == PASS_NONE) &&
          (ctx_first_ready[younger] || !ctx_second_ok[older])) begin
        pick_valid = 1'b1;
        pick_ctx   = younger;
      end else if ((older_pass == PASS_NONE) && !ctx_first_ready[older] && younger_fresh) begin
        pick_valid = ctx_first_ready[younger];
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

  // A pass goes to the port from registers, and none is picked while one
  // is on its way
  reg  pass_push_reg;
  reg  push_ctx_reg;
  reg  push_second_reg;
  reg  push_wait_reg;
  wire pass_pick = !load_open && !pass_push_reg && !flush_reg && pick_valid;

  always @(posedge clk) begin
    if (rst) begin
      pass_push_reg <= 1'b0;
    end else begin
      pass_push_reg <= pass_pick;
    end
  end

  always @(posedge clk) begin
    push_ctx_reg    <= pick_ctx;
    push_second_reg <= pick_second;
    push_wait_reg   <= pick_second && (pick_ctx == last_push_ctx_reg);
  end

  // --------------------------------------------------------------------------
  // Scratchpad port
  // --------------------------------------------------------------------------
  reg clear_reg;
  wire port_ctx;
  wire port_idle;
  wire retire;
  wire first_storing;
  wire storing_ctx;
  wire [SW-1:0] load_seq;
  wire [SW-1:0] load_granted;
  wire [SW-1:0] load_done;
  wire [SW-1:0] store_done;
  wire [SW-1:0] compute_seq;
  wire [SW-1:0] compute_read;
  wire [SW-1:0] compute_done;
  wire load_valid;
  wire load_buffer;
  wire [4:0] load_row;
  wire [1:0] load_logc;
  wire [ROW_W-1:0] load_data;
  wire store_fetch;
  wire store_buffer;
  wire store_copy;
  wire [4:0] store_row;
  wire [1:0] store_logc;
  wire store_advance;
  wire [ROW_W-1:0] store_data;

  bxm_ntt_port #(
      .LANES(LANES),
      .BW   (BW)
  ) u_port (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush_reg),
      .clear        (clear_reg),
      .ctx_job      (ctx_job_reg),
      .ctx_inverse  (ctx_inverse_reg),
      .ctx_xform    ({ctx_xform_reg[1], ctx_xform_reg[0]}),
      .ctx_src      ({ctx_src_reg[1], ctx_src_reg[0]}),
      .ctx_dst      ({ctx_dst_reg[1], ctx_dst_reg[0]}),
      .ctx_logn_code({ctx_logn_code_reg[1], ctx_logn_code_reg[0]}),
      .ctx_logn     ({ctx_logn[1], ctx_logn[0]}),
      .ctx_batches  ({ctx_batches_reg[1], ctx_batches_reg[0]}),
      .ctx_p        (p_flat),
      .ctx_plain_t  (plain_t_flat),
      .pass_push    (pass_push_reg),
      .push_ctx     (push_ctx_reg),
      .push_second  (push_second_reg),
      .push_wait    (push_wait_reg),
      .pass_ctx     (pass_ctx_reg),
      .pass_second  (pass_second_reg),
      .load_open    (load_open),
      .compute_read (compute_read),
      .load_seq     (load_seq),
      .load_granted (load_granted),
      .load_done    (load_done),
      .store_done   (store_done),
      .retire       (retire),
      .first_storing(first_storing),
      .storing_ctx  (storing_ctx),
      .port_ctx     (port_ctx),
      .idle         (port_idle),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_write    (req_write),
      .req_mode     (req_mode),
      .req_job      (req_job),
      .req_lp       (req_lp),
      .req_row      (req_row),
      .req_logn     (req_logn),
      .req_wdata    (req_wdata),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .load_valid   (load_valid),
      .load_buffer  (load_buffer),
      .load_row     (load_row),
      .load_logc    (load_logc),
      .load_data    (load_data),
      .store_fetch  (store_fetch),
      .store_buffer (store_buffer),
      .store_copy   (store_copy),
      .store_row    (store_row),
      .store_logc   (store_logc),
      .store_advance(store_advance),
      .store_data   (store_data)
  );

  // --------------------------------------------------------------------------
  // Twiddle tables, one set per held micro-op
  // --------------------------------------------------------------------------
  wire [128*MW-1:0] table_base;
  wire [2*MW-1:0] table_group_low;
  wire [2*MW-1:0] table_group_high;
  wire [5:0] base_rounds;
  wire [1:0] table_done;
  wire [1:0] table_busy;
  wire [1:0] issue;
  wire [4:0] issue_index;
  wire [2:0] issue_loge;
  wire [2:0] issue_stage;
  wire [1:0] prefetch;
  wire [4:0] prefetch_index;
  wire [2:0] prefetch_loge;
  wire [2:0] prefetch_stage;

  genvar entry;
  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_table
      bxm_ntt_table #(
          .LANES(LANES)
      ) u_table (
          .clk             (clk),
          .rst             (rst),
          .p               (p_flat[entry*MW+:MW]),
          .mu              (mu_flat[entry*MUW+:MUW]),
          .seeds           (seed_flat[entry*SEEDS*MW+:SEEDS*MW]),
          .logn            (ctx_logn[entry]),
          .init            (table_init_reg[entry]),
          .abort           (flush_reg),
          .base_rounds     (base_rounds[entry*3+:3]),
          .table_done      (table_done[entry]),
          .table_near      (table_near[entry]),
          .busy            (table_busy[entry]),
          .issue           (issue[entry]),
          .issue_index     (issue_index),
          .issue_loge      (issue_loge),
          .issue_stage     (issue_stage),
          .prefetch        (prefetch[entry]),
          .prefetch_index  (prefetch_index),
          .prefetch_loge   (prefetch_loge),
          .prefetch_stage  (prefetch_stage),
          .base_table      (table_base[entry*64*MW+:64*MW]),
          .group_scale_low (table_group_low[entry*MW+:MW]),
          .group_scale_high(table_group_high[entry*MW+:MW])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Compute
  // --------------------------------------------------------------------------
  wire lanes_empty;
  wire result_valid;
  wire read_valid;
  wire read_two;
  wire read_buffer;
  wire read_copy;
  wire [1:0] read_logc;
  wire [4:0] read_row_a;
  wire [4:0] read_row_b;
  wire [ROW_W-1:0] read_data_a;
  wire [ROW_W-1:0] read_data_b;
  wire write_valid;
  wire write_two;
  wire write_buffer;
  wire write_copy;
  wire [1:0] write_logc;
  wire [4:0] write_row_a;
  wire [4:0] write_row_b;
  wire [ROW_W-1:0] write_data_a;
  wire [ROW_W-1:0] write_data_b;

  bxm_ntt_compute #(
      .LANES(LANES),
      .BW   (BW)
  ) u_compute (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush_reg),
      .clear            (clear_reg),
      .ctx_inverse      (ctx_inverse_reg),
      .ctx_logn         ({ctx_logn[1], ctx_logn[0]}),
      .ctx_batches      ({ctx_batches_reg[1], ctx_batches_reg[0]}),
      .ctx_const        (ctx_const_reg),
      .ctx_p            (p_flat),
      .ctx_mu           (mu_flat),
      .ctx_ninv         (ninv_flat),
      .ctx_seeds        (seed_flat),
      .base_tables      (table_base),
      .group_scales_low (table_group_low),
      .group_scales_high(table_group_high),
      .table_done       (table_done),
      .base_rounds      (base_rounds),
      .pass_ctx         (pass_ctx_reg),
      .pass_second      (pass_second_reg),
      .load_granted     (load_granted),
      .compute_seq      (compute_seq),
      .compute_read     (compute_read),
      .compute_done     (compute_done),
      .lanes_empty      (lanes_empty),
      .fire             (ntt_fire),
      .issue            (issue),
      .issue_index      (issue_index),
      .issue_loge       (issue_loge),
      .issue_stage      (issue_stage),
      .prefetch         (prefetch),
      .prefetch_index   (prefetch_index),
      .prefetch_loge    (prefetch_loge),
      .prefetch_stage   (prefetch_stage),
      .read_valid       (read_valid),
      .read_two         (read_two),
      .read_buffer      (read_buffer),
      .read_copy        (read_copy),
      .read_logc        (read_logc),
      .read_row_a       (read_row_a),
      .read_row_b       (read_row_b),
      .read_data_a      (read_data_a),
      .read_data_b      (read_data_b),
      .write_valid      (result_valid),
      .write_two        (write_two),
      .write_buffer     (write_buffer),
      .write_copy       (write_copy),
      .write_logc       (write_logc),
      .write_row_a      (write_row_a),
      .write_row_b      (write_row_b),
      .write_data_a     (write_data_a),
      .write_data_b     (write_data_b)
  );

  // --------------------------------------------------------------------------
  // Batch buffers
  // --------------------------------------------------------------------------
  // Results of a killed job stop here. Every buffer enable is held off in
  // reset, because the block registers behind them are only defined after
  // the first reset edge.
  wire load_enable = load_valid && !rst;
  wire store_enable = store_fetch && !rst;
  wire advance_enable = store_advance && !rst;
  wire read_enable = read_valid && !rst;

  assign write_valid = result_valid && !flush_reg && !rst;

  bxm_ntt_buffer #(
      .LANES(LANES)
  ) u_buffer (
      .clk          (clk),
      .load_valid   (load_enable),
      .load_buffer  (load_buffer),
      .load_row     (load_row),
      .load_logc    (load_logc),
      .load_data    (load_data),
      .store_valid  (store_enable),
      .store_buffer (store_buffer),
      .store_copy   (store_copy),
      .store_row    (store_row),
      .store_logc   (store_logc),
      .store_advance(advance_enable),
      .store_data   (store_data),
      .read_valid   (read_enable),
      .read_two     (read_two),
      .read_buffer  (read_buffer),
      .read_copy    (read_copy),
      .read_logc    (read_logc),
      .read_row_a   (read_row_a),
      .read_row_b   (read_row_b),
      .read_data_a  (read_data_a),
      .read_data_b  (read_data_b),
      .write_valid  (write_valid),
      .write_two    (write_two),
      .write_buffer (write_buffer),
      .write_copy   (write_copy),
      .write_logc   (write_logc),
      .write_row_a  (write_row_a),
      .write_row_b  (write_row_b),
      .write_data_a (write_data_a),
      .write_data_b (write_data_b)
  );

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  wire       quiet = port_idle && lanes_empty && (table_busy == 2'b00) && const_idle;
  wire       flush_next = (flush_reg || kill_hit) && !clear_reg;
  reg  [1:0] ctx_valid_next;
  reg        done_reg;
  reg        ack_reg;
  reg        other_ack_reg;
  reg        active_reg;

  always @(*) begin
    ctx_valid_next = ctx_valid_reg;
    if (move) ctx_valid_next[tail_reg] = 1'b1;
    if (retire) ctx_valid_next[port_ctx] = 1'b0;
    if (clear_reg) ctx_valid_next = 2'b00;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_empty_reg          <= 1'b1;
      ctx_valid_reg         <= 2'b00;
      ctx_const_reg         <= 2'b00;
      ctx_load_words_reg    <= 2'b00;
      ctx_first_storing_reg <= 2'b00;
      ctx_pass_reg[0]       <= PASS_NONE;
      ctx_pass_reg[1]       <= PASS_NONE;
      head_reg              <= 1'b0;
      tail_reg              <= 1'b0;
      flush_reg             <= 1'b0;
      push_ptr_reg          <= 2'd0;
      last_push_ctx_reg     <= 1'b0;
      done_reg              <= 1'b0;
      ack_reg               <= 1'b0;
      other_ack_reg         <= 1'b0;
      clear_reg             <= 1'b0;
      active_reg            <= 1'b0;
    end else begin
      ctx_valid_reg <= ctx_valid_next;
      flush_reg     <= flush_next;
      active_reg    <= (ctx_valid_next != 2'b00) || flush_next;
      clear_reg     <= flush_reg && quiet && !clear_reg;

      // A pass can still end while a kill drains, because a granted last
      // row finishes it. Its uop_done is held back, since bxm_cmd has
      // already counted the micro-op as killed.
      done_reg      <= retire && !kill_hit && !flush_reg;

      // Kill answers, one pulse each
      ack_reg       <= clear_reg || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!clear_reg) begin
        other_ack_reg <= 1'b0;
      end

      // Input register
      if (accept) begin
        in_empty_reg <= accept_killed;
      end else if (move || in_killed) begin
        in_empty_reg <= 1'b1;
      end

      // Held micro-ops
      if (move) begin
        ctx_const_reg[tail_reg]         <= 1'b0;
        ctx_load_words_reg[tail_reg]    <= 1'b0;
        ctx_first_storing_reg[tail_reg] <= 1'b0;
        ctx_pass_reg[tail_reg]          <= PASS_NONE;
        tail_reg                        <= !tail_reg;
      end
      if (retire) begin
        head_reg <= !head_reg;
      end
      if (first_storing) begin
        ctx_first_storing_reg[storing_ctx] <= 1'b1;
      end

      // Constants and tables
      if (table_init_reg[0]) ctx_const_reg[0] <= 1'b1;
      if (table_init_reg[1]) ctx_const_reg[1] <= 1'b1;
      if (const_load_words && !kill_hit) ctx_load_words_reg[const_ctx] <= 1'b1;

      // Pass order
      if (pass_pick) begin
        pass_ctx_reg[push_ptr_reg]    <= pick_ctx;
        pass_second_reg[push_ptr_reg] <= pick_second;
        push_ptr_reg                  <= push_ptr_reg + 2'd1;
        last_push_ctx_reg             <= pick_ctx;
        ctx_pass_reg[pick_ctx]        <= pick_second ? PASS_BOTH : PASS_FIRST;
      end

      // Kill: stop at the row boundary, drain, then drop everything held
      if (clear_reg) begin
        ctx_const_reg         <= 2'b00;
        ctx_load_words_reg    <= 2'b00;
        ctx_first_storing_reg <= 2'b00;
        ctx_pass_reg[0]       <= PASS_NONE;
        ctx_pass_reg[1]       <= PASS_NONE;
        head_reg              <= 1'b0;
        tail_reg              <= 1'b0;
        push_ptr_reg          <= 2'd0;
      end
    end
  end

  assign uop_done   = done_reg;
  assign kill_ack   = ack_reg;
  assign ntt_active = active_reg;

  // Fields this unit leaves unread, and counters only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, uop[`BXM_UOP_W-1:42], uop[`BXM_UOP_SRC1], load_seq, store_done,
                     compute_seq, compute_done, load_done};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
