// ============================================================================
// bxm_ntt_port.v : NTT batch loads and stores on the scratchpad port
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_port #(
    parameter LANES = 64,
    parameter BW    = 4
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     flush,
    input  wire                     clear,
    // Held micro-ops
    input  wire [              1:0] ctx_job,
    input  wire [              1:0] ctx_inverse,
    input  wire [              3:0] ctx_xform,
    input  wire [  2*`BXM_LP_W-1:0] ctx_src,
    input  wire [  2*`BXM_LP_W-1:0] ctx_dst,
    input  wire [              3:0] ctx_logn_code,
    input  wire [              7:0] ctx_logn,
    input  wire [         2*BW-1:0] ctx_batches,
    input  wire [    2*`BXM_MW-1:0] ctx_p,
    input  wire [             63:0] ctx_plain_t,
    // Pass list
    input  wire                     pass_push,
    input  wire                     push_ctx,
    input  wire                     push_second,
    input  wire                     push_wait,
    input  wire [              3:0] pass_ctx,
    input  wire [              3:0] pass_second,
    output wire                     load_open,
    // Batch progress
    input  wire [              3:0] compute_read,
    output wire [              3:0] load_seq,
    output wire [              3:0] load_granted,
    output wire [              3:0] load_done,
    output wire [              3:0] store_done,
    output wire                     retire,
    output wire                     first_storing,
    output wire                     storing_ctx,
    output wire                     port_ctx,
    output wire                     idle,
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
    // Batch buffer
    output wire                     load_valid,
    output wire                     load_buffer,
    output wire [              4:0] load_row,
    output wire [              1:0] load_logc,
    output wire [LANES*`BXM_MW-1:0] load_data,
    output wire                     store_fetch,
    output wire                     store_buffer,
    output wire                     store_copy,
    output wire [              4:0] store_row,
    output wire [              1:0] store_logc,
    output wire                     store_advance,
    input  wire [LANES*`BXM_MW-1:0] store_data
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
  localparam integer RD_LAT = `BXM_SPAD_RD_LAT;
  localparam integer SW = 4;
  localparam [BW-1:0] ONE_BATCH = 1;
  localparam [SW-1:0] ONE_SEQ = 1;
  localparam [SW-1:0] TWO_SEQ = 2;

  localparam [1:0] XFORM_RED = 2'd1;
  localparam [1:0] XFORM_LIFT = 2'd2;

  `include "bxm_ntt_defs.vh"

  // Stride pass: groups of A = N / G, contiguous pass: groups of G
  function automatic [2:0] group_log;
    input stride;
    input [3:0] logn;
    begin
      if (stride) group_log = (logn == 4'd14) ? 3'd7 : 3'd6;
      else group_log = (logn == 4'd12) ? 3'd6 : 3'd7;
    end
  endfunction

  wire [1:0] xform[0:1];
  wire [LPW-1:0] src[0:1];
  wire [LPW-1:0] dst[0:1];
  wire [1:0] logn_code[0:1];
  wire [3:0] logn[0:1];
  wire [BW-1:0] batches[0:1];
  wire [MW-1:0] p_value[0:1];
  wire [31:0] plain_t[0:1];

  genvar entry;
  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_ctx
      assign xform[entry]     = ctx_xform[entry*2+:2];
      assign src[entry]       = ctx_src[entry*LPW+:LPW];
      assign dst[entry]       = ctx_dst[entry*LPW+:LPW];
      assign logn_code[entry] = ctx_logn_code[entry*2+:2];
      assign logn[entry]      = ctx_logn[entry*4+:4];
      assign batches[entry]   = ctx_batches[entry*BW+:BW];
      assign p_value[entry]   = ctx_p[entry*MW+:MW];
      assign plain_t[entry]   = ctx_plain_t[entry*32+:32];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Batch bookkeeping
  // --------------------------------------------------------------------------
  reg [1:0] store_ptr_reg;
  reg load_open_reg;
  reg load_ctx_reg;
  reg load_second_reg;
  reg [BW-1:0] load_batch_reg;
  reg [SW-1:0] load_seq_reg;
  reg [SW-1:0] load_granted_reg;
  reg [SW-1:0] load_done_reg;
  reg [SW-1:0] store_seq_reg;
  reg [SW-1:0] store_done_reg;
  reg [BW-1:0] store_batch_reg;

  wire [SW-1:0] load_ahead = load_seq_reg - store_done_reg;
  // A second pass that follows its own first pass loads once every row
  // before it has gone to the request registers, which keep port order
  reg load_wait_reg;
  wire load_ready = load_open_reg && (load_ahead < TWO_SEQ) &&
                    (!load_wait_reg || (store_done_reg == load_seq_reg));
  wire load_last = (load_batch_reg == batches[load_ctx_reg] - ONE_BATCH);
  wire store_ready = (store_seq_reg != compute_read);
  wire store_ctx = pass_ctx[store_ptr_reg];
  wire store_second = pass_second[store_ptr_reg];
  wire store_last = (store_batch_reg == batches[store_ctx] - ONE_BATCH);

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
  reg idle_reg;
  reg retire_reg;
  reg first_storing_reg;
  reg storing_ctx_reg;
  reg stored_ctx_reg;

  wire port_inverse = ctx_inverse[port_ctx_reg];
  wire [3:0] port_logn = logn[port_ctx_reg];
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

  // --------------------------------------------------------------------------
  // Store read-ahead
  // --------------------------------------------------------------------------
  // A buffer row reaches the port two cycles after its read, through the
  // buffer output and the parent's store register. The read and the
  // register load are both decided a cycle ahead and issued from registers,
  // so the grant never reaches the buffer in its own cycle. Up to three rows
  // are owed at once: one at the buffer output, one in the store register
  // and one in the skid row, which takes the store register's row when the
  // register is reloaded before that row is taken into the request
  // registers. That keeps one row a cycle under any grant pattern.
  wire store_inverse = ctx_inverse[store_ctx];
  wire store_stride = store_inverse ? store_second : !store_second;
  wire [2:0] store_loge = group_log(store_stride, logn[store_ctx]);

  reg fetch_reg;
  reg [4:0] fetch_row_reg;
  reg [5:0] fetch_next_reg;
  reg fetch_copy_reg;
  reg [1:0] fetch_logc_reg;
  reg ram_valid_reg;
  reg advance_reg;
  reg stage_valid_reg;
  reg skid_valid_reg;
  reg [ROW_W-1:0] skid_data_reg;
  wire take;
  wire port_last;

  // A taken row leaves the skid first, then the store register
  wire store_pop = take && port_store_reg;
  wire stage_pop = store_pop && !skid_valid_reg;
  wire skid_take = advance_reg && stage_valid_reg && !stage_pop;
  wire skid_next = skid_take || (skid_valid_reg && !store_pop);
  wire stage_next = advance_reg ? ram_valid_reg : stage_valid_reg && !stage_pop;
  wire ram_next = fetch_reg || (ram_valid_reg && !advance_reg);

  // The register is reloaded only where its row can move to the skid, and the
  // buffer is read only where its output row moves to the register
  wire advance_more = ram_next && !(skid_next && stage_next);
  wire fetch_more = port_busy_reg && port_store_reg && !flush &&
                    (fetch_next_reg != BUF_ROWS[5:0]) && (!ram_next || advance_more);

  assign store_fetch = fetch_reg;
  assign store_row = fetch_row_reg;
  assign store_buffer = port_buffer_reg;
  assign store_copy = fetch_copy_reg;
  assign store_logc = fetch_logc_reg;
  assign store_advance = advance_reg;

  assign port_last = (port_row_reg == BUF_ROWS[4:0] - 5'd1);

  wire port_start_store = !port_busy_reg && !flush && store_ready;
  wire port_start_load = !port_busy_reg && !flush && !store_ready && load_ready;

  always @(posedge clk) begin
    if (skid_take) skid_data_reg <= store_data;
  end

  always @(posedge clk) begin
    if (rst) begin
      fetch_reg       <= 1'b0;
      fetch_row_reg   <= 5'd0;
      fetch_next_reg  <= 6'd0;
      fetch_copy_reg  <= 1'b0;
      fetch_logc_reg  <= 2'd0;
      ram_valid_reg   <= 1'b0;
      advance_reg     <= 1'b0;
      stage_valid_reg <= 1'b0;
      skid_valid_reg  <= 1'b0;
    end else if (port_start_store) begin
      fetch_reg       <= 1'b1;
      fetch_row_reg   <= 5'd0;
      fetch_next_reg  <= 6'd1;
      fetch_copy_reg  <= store_loge[0] ^ (store_inverse && store_stride);
      fetch_logc_reg  <= logc_of(store_loge);
      ram_valid_reg   <= 1'b0;
      advance_reg     <= 1'b0;
      stage_valid_reg <= 1'b0;
      skid_valid_reg  <= 1'b0;
    end else begin
      fetch_reg <= fetch_more;
      if (fetch_more) begin
        fetch_row_reg  <= fetch_next_reg[4:0];
        fetch_next_reg <= fetch_next_reg + 6'd1;
      end
      ram_valid_reg   <= ram_next;
      advance_reg     <= advance_more;
      stage_valid_reg <= stage_next;
      skid_valid_reg  <= skid_next;
    end
  end

  // --------------------------------------------------------------------------
  // Request registers
  // --------------------------------------------------------------------------
  // Every request field leaves a register at the unit pin. The port offers
  // its next row and the registers take it when they are empty or granted,
  // so a run of rows still goes out one a cycle. A kill stops the offer at
  // once, and a row already in the registers waits for its grant.
  reg req_valid_reg;
  reg req_write_reg;
  reg req_mode_reg;
  reg req_job_reg;
  reg [LPW-1:0] req_lp_reg;
  reg [9:0] req_row_reg;
  reg [1:0] req_logn_reg;
  reg [ROW_W-1:0] req_wdata_reg;

  // Buffer side of the row in the registers, for the read tags and the pass end
  reg req_ctx_reg;
  reg req_second_reg;
  reg req_buffer_reg;
  reg [4:0] req_buffer_row_reg;
  reg [1:0] req_logc_reg;
  reg req_last_reg;
  reg req_pass_last_reg;

  wire offer = port_busy_reg && (!port_store_reg || stage_valid_reg || skid_valid_reg) && !flush;
  wire grant = req_valid_reg && req_ready;
  wire req_valid_next = take || (req_valid_reg && !req_ready);
  wire store_finish = grant && req_last_reg && req_write_reg;

  assign take = offer && (!req_valid_reg || req_ready);

  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg      <= 1'b0;
      req_write_reg      <= 1'b0;
      req_mode_reg       <= 1'b0;
      req_job_reg        <= 1'b0;
      req_lp_reg         <= {LPW{1'b0}};
      req_row_reg        <= 10'd0;
      req_logn_reg       <= 2'd0;
      req_ctx_reg        <= 1'b0;
      req_second_reg     <= 1'b0;
      req_buffer_reg     <= 1'b0;
      req_buffer_row_reg <= 5'd0;
      req_logc_reg       <= 2'd0;
      req_last_reg       <= 1'b0;
      req_pass_last_reg  <= 1'b0;
    end else begin
      req_valid_reg <= req_valid_next;
      if (take) begin
        req_write_reg <= port_store_reg;
        req_mode_reg <= port_stride ? `BXM_SPAD_STRIDE : `BXM_SPAD_ROW;
        req_job_reg <= ctx_job[port_ctx_reg];
        req_lp_reg <= (port_store_reg || port_second_reg) ? dst[port_ctx_reg] : src[port_ctx_reg];
        req_row_reg <= port_spad_row[9:0];
        req_logn_reg <= logn_code[port_ctx_reg];
        req_ctx_reg <= port_ctx_reg;
        req_second_reg <= port_second_reg;
        req_buffer_reg <= port_buffer_reg;
        req_buffer_row_reg <= port_row_reg;
        req_logc_reg <= port_logc;
        req_last_reg <= port_last;
        req_pass_last_reg <= port_pass_last_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take) req_wdata_reg <= skid_valid_reg ? skid_data_reg : store_data;
  end

  assign req_valid = req_valid_reg;
  assign req_write = req_write_reg;
  assign req_mode  = req_mode_reg;
  assign req_job   = req_job_reg;
  assign req_lp    = req_lp_reg;
  assign req_row   = req_row_reg;
  assign req_logn  = req_logn_reg;
  assign req_wdata = req_wdata_reg;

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
    tag_row_reg[0]  <= req_buffer_row_reg;
    tag_logc_reg[0] <= req_logc_reg;
    tag_buffer_reg  <= {tag_buffer_reg[RD_LAT-2:0], req_buffer_reg};
    tag_ctx_reg     <= {tag_ctx_reg[RD_LAT-2:0], req_ctx_reg};
    for (tag = 1; tag < RD_LAT; tag = tag + 1) begin
      tag_row_reg[tag]  <= tag_row_reg[tag-1];
      tag_logc_reg[tag] <= tag_logc_reg[tag-1];
    end
  end

  // --------------------------------------------------------------------------
  // Loaded rows
  // --------------------------------------------------------------------------
  // Rows are registered after the load transform, so the buffer write starts
  // at a register. The load counts that release the butterflies allow for
  // the extra cycle, and a row that lands after a kill has drained the port
  // is never read.
  wire             rows_ctx = tag_ctx_reg[RD_LAT-1];
  wire             rows_red = tag_first_reg[RD_LAT-1] && (xform[rows_ctx] == XFORM_RED);
  wire             rows_lift = tag_first_reg[RD_LAT-1] && (xform[rows_ctx] == XFORM_LIFT);
  wire [   MW-1:0] rows_p = p_value[rows_ctx];
  wire [     31:0] rows_t = plain_t[rows_ctx];
  wire [ROW_W-1:0] rows_data;

  // Load transforms, one conditional subtract or the centred lift from t
  genvar load_lane;
  generate
    for (load_lane = 0; load_lane < LANES; load_lane = load_lane + 1) begin : g_load
      wire [MW-1:0] word = rd_data[load_lane*MW+:MW];
      wire [  MW:0] reduced = {1'b0, word} - {1'b0, rows_p};
      wire [MW-1:0] lifted = word + rows_p - {4'd0, rows_t};
      wire          upper = ({word, 1'b0} > {5'd0, rows_t});
      assign rows_data[load_lane*MW+:MW] = (rows_red && !reduced[MW]) ? reduced[MW-1:0] :
                                           (rows_lift && upper) ? lifted : word;
    end
  endgenerate

  reg             load_valid_reg;
  reg             load_buffer_reg;
  reg [      4:0] load_row_reg;
  reg [      1:0] load_logc_reg;
  reg [ROW_W-1:0] load_data_reg;

  always @(posedge clk) begin
    load_buffer_reg <= tag_buffer_reg[RD_LAT-1];
    load_row_reg    <= tag_row_reg[RD_LAT-1];
    load_logc_reg   <= tag_logc_reg[RD_LAT-1];
    load_data_reg   <= rows_data;
  end

  assign load_valid  = load_valid_reg;
  assign load_buffer = load_buffer_reg;
  assign load_row    = load_row_reg;
  assign load_logc   = load_logc_reg;
  assign load_data   = load_data_reg;

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      store_ptr_reg      <= 2'd0;
      load_open_reg      <= 1'b0;
      load_ctx_reg       <= 1'b0;
      load_second_reg    <= 1'b0;
      load_batch_reg     <= {BW{1'b0}};
      load_seq_reg       <= {SW{1'b0}};
      load_granted_reg   <= {SW{1'b0}};
      load_done_reg      <= {SW{1'b0}};
      store_seq_reg      <= {SW{1'b0}};
      store_done_reg     <= {SW{1'b0}};
      store_batch_reg    <= {BW{1'b0}};
      port_busy_reg      <= 1'b0;
      port_store_reg     <= 1'b0;
      port_ctx_reg       <= 1'b0;
      port_second_reg    <= 1'b0;
      port_buffer_reg    <= 1'b0;
      port_pass_last_reg <= 1'b0;
      port_batch_reg     <= {BW{1'b0}};
      port_row_reg       <= 5'd0;
      retire_reg         <= 1'b0;
      first_storing_reg  <= 1'b0;
      storing_ctx_reg    <= 1'b0;
      stored_ctx_reg     <= 1'b0;
      load_wait_reg      <= 1'b0;
      tag_valid_reg      <= {RD_LAT{1'b0}};
      tag_last_reg       <= {RD_LAT{1'b0}};
      tag_first_reg      <= {RD_LAT{1'b0}};
      load_valid_reg     <= 1'b0;
      idle_reg           <= 1'b1;
    end else begin
      load_valid_reg <= tag_valid_reg[RD_LAT-1] && rd_valid;
      idle_reg       <= (tag_valid_reg[RD_LAT-2:0] == {(RD_LAT - 1) {1'b0}}) &&
                        !(grant && !req_write_reg) && !req_valid_next;

      if (pass_push) begin
        load_open_reg   <= 1'b1;
        load_ctx_reg    <= push_ctx;
        load_second_reg <= push_second;
        load_wait_reg   <= push_wait;
        load_batch_reg  <= {BW{1'b0}};
      end

      // Read tags
      tag_valid_reg <= {tag_valid_reg[RD_LAT-2:0], grant && !req_write_reg};
      tag_last_reg  <= {tag_last_reg[RD_LAT-2:0], req_last_reg};
      tag_first_reg <= {tag_first_reg[RD_LAT-2:0], !req_second_reg};
      if (grant && !req_write_reg && req_last_reg) load_granted_reg <= load_granted_reg + ONE_SEQ;
      if (tag_valid_reg[RD_LAT-1] && tag_last_reg[RD_LAT-1])
        load_done_reg <= load_done_reg + ONE_SEQ;

      // Pass ends, on the grant of the last store row, and the start of the
      // last store of a first pass
      retire_reg        <= store_finish && req_pass_last_reg && req_second_reg;
      first_storing_reg <= port_start_store && store_last && !store_second;
      if (store_finish) stored_ctx_reg <= req_ctx_reg;
      if (port_start_store) storing_ctx_reg <= store_ctx;

      // Port transfers
      if (take) begin
        port_row_reg <= port_row_reg + 5'd1;
        if (port_last) begin
          port_busy_reg <= 1'b0;
          if (port_store_reg) store_done_reg <= store_done_reg + ONE_SEQ;
        end
      end else if (port_start_store) begin
        port_busy_reg      <= 1'b1;
        port_store_reg     <= 1'b1;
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
        load_wait_reg      <= 1'b0;
        if (load_last) load_open_reg <= 1'b0;
      end

      // Kill: the port stops at the row boundary, the counters clear when quiet
      if (flush) port_busy_reg <= 1'b0;
      if (clear) begin
        store_ptr_reg   <= 2'd0;
        load_open_reg   <= 1'b0;
        load_wait_reg   <= 1'b0;
        load_seq_reg    <= {SW{1'b0}};
        load_granted_reg <= {SW{1'b0}};
        load_done_reg   <= {SW{1'b0}};
        store_seq_reg   <= {SW{1'b0}};
        store_done_reg  <= {SW{1'b0}};
        store_batch_reg <= {BW{1'b0}};
      end
    end
  end

  assign load_open     = load_open_reg;
  assign load_seq      = load_seq_reg;
  assign load_granted  = load_granted_reg;
  assign load_done     = load_done_reg;
  assign store_done    = store_done_reg;
  assign retire        = retire_reg;
  assign first_storing = first_storing_reg;
  assign storing_ctx   = storing_ctx_reg;
  assign port_ctx      = stored_ctx_reg;
  assign idle          = idle_reg;

  // Row bits beyond the scratchpad row field
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, port_spad_row[15:10], port_group_linear[15:7], MODE_CT, MODE_GS,
                     MODE_SCALE};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
