// ============================================================================
// bxm_ntt_compute.v : NTT batch sequencer, twiddles and butterfly lanes
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_compute #(
    parameter LANES = 64,
    parameter BW    = 4
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     flush,
    input  wire                     clear,
    // Held micro-ops and their tables
    input  wire [              1:0] ctx_inverse,
    input  wire [              7:0] ctx_logn,
    input  wire [         2*BW-1:0] ctx_batches,
    input  wire [              1:0] ctx_const,
    input  wire [    2*`BXM_MW-1:0] ctx_p,
    input  wire [    2*`BXM_MW+9:0] ctx_mu,
    input  wire [    2*`BXM_MW-1:0] ctx_ninv,
    input  wire [   28*`BXM_MW-1:0] ctx_seeds,
    input  wire [  128*`BXM_MW-1:0] base_tables,
    input  wire [    2*`BXM_MW-1:0] group_scales_low,
    input  wire [    2*`BXM_MW-1:0] group_scales_high,
    input  wire [              1:0] table_done,
    input  wire [              5:0] base_rounds,
    // Pass list and batch progress
    input  wire [              3:0] pass_ctx,
    input  wire [              3:0] pass_second,
    input  wire [              3:0] load_granted,
    output wire [              3:0] compute_seq,
    output wire [              3:0] compute_read,
    output wire [              3:0] compute_done,
    output wire                     lanes_empty,
    output wire                     fire,
    // Contiguous operations, to the tables
    output wire [              1:0] issue,
    output wire [              4:0] issue_index,
    output wire [              2:0] issue_loge,
    output wire [              2:0] issue_stage,
    output wire [              1:0] prefetch,
    output wire [              4:0] prefetch_index,
    output wire [              2:0] prefetch_loge,
    output wire [              2:0] prefetch_stage,
    // Batch buffer
    output wire                     read_valid,
    output wire                     read_two,
    output wire                     read_buffer,
    output wire                     read_copy,
    output wire [              1:0] read_logc,
    output wire [              4:0] read_row_a,
    output wire [              4:0] read_row_b,
    input  wire [LANES*`BXM_MW-1:0] read_data_a,
    input  wire [LANES*`BXM_MW-1:0] read_data_b,
    output wire                     write_valid,
    output wire                     write_two,
    output wire                     write_buffer,
    output wire                     write_copy,
    output wire [              1:0] write_logc,
    output wire [              4:0] write_row_a,
    output wire [              4:0] write_row_b,
    output wire [LANES*`BXM_MW-1:0] write_data_a,
    output wire [LANES*`BXM_MW-1:0] write_data_b
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer MW = `BXM_MW;
  localparam integer MUW = MW + 5;
  localparam integer ROW_W = LANES * MW;
  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer LOG_BEAT = LOG_LANES + 1;
  localparam integer SEEDS = 14;
  localparam integer SW = 4;
  localparam [BW-1:0] ONE_BATCH = 1;
  localparam [SW-1:0] ONE_SEQ = 1;

  // Twiddle controls registered, the twiddle multiply, the butterfly, then
  // the result rows are registered
  localparam integer TW_LAT = 9;
  localparam integer BF_LAT = 10;
  localparam integer RESULT_LAT = TW_LAT + BF_LAT;
  localparam integer WB_LAT = RESULT_LAT + 1;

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

  // Stage of a step, counted down in the inverse transform
  function automatic [2:0] stage_of;
    input inverse;
    input [2:0] loge;
    input [2:0] step;
    begin
      stage_of = inverse ? loge - 3'd1 - step : step;
    end
  endfunction

  // Buffer rows depend on E only through its row spacing, so the operation
  // pipeline carries that and the narrow-beat flag in place of log2 E
  function automatic [2:0] loge_of_logc;
    input [1:0] logc;
    begin
      loge_of_logc = LOG_BEAT[2:0] + {1'b0, logc};
    end
  endfunction

  wire [3:0] logn[0:1];
  wire [BW-1:0] batches[0:1];
  wire [MW-1:0] p_value[0:1];
  wire [MUW-1:0] mu_value[0:1];
  wire [2:0] rounds[0:1];

  genvar entry;
  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_ctx
      assign logn[entry]     = ctx_logn[entry*4+:4];
      assign batches[entry]  = ctx_batches[entry*BW+:BW];
      assign p_value[entry]  = ctx_p[entry*MW+:MW];
      assign mu_value[entry] = ctx_mu[entry*MUW+:MUW];
      assign rounds[entry]   = base_rounds[entry*3+:3];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Compute sequencer
  // --------------------------------------------------------------------------
  reg [1:0] compute_ptr_reg;
  reg [SW-1:0] compute_seq_reg;
  reg [SW-1:0] compute_read_reg;
  reg [SW-1:0] compute_done_reg;
  reg [BW-1:0] compute_batch_reg;
  reg compute_busy_reg;
  reg [2:0] compute_step_reg;
  reg [4:0] compute_op_reg;
  reg [MW-1:0] lane_p_reg;
  reg [MW+4:0] lane_mu_reg;

  reg compute_ctx_reg;
  reg compute_second_reg;

  // The batch about to start is looked up in the pass list, the running
  // one is held in registers to keep the list off the twiddle path
  wire next_ctx = pass_ctx[compute_ptr_reg];
  wire next_second = pass_second[compute_ptr_reg];
  wire next_stride = ctx_inverse[next_ctx] ? next_second : !next_second;
  wire compute_inverse = ctx_inverse[compute_ctx_reg];
  wire [3:0] compute_logn = logn[compute_ctx_reg];
  wire compute_batch_last = (compute_batch_reg == batches[compute_ctx_reg] - ONE_BATCH);
  wire compute_stride = compute_inverse ? compute_second_reg : !compute_second_reg;
  wire [2:0] compute_loge = group_log(compute_stride, compute_logn);
  wire compute_scale = compute_inverse && compute_stride && (compute_step_reg == compute_loge);
  wire [2:0] compute_stage = stage_of(compute_inverse, compute_loge, compute_step_reg);
  wire [4:0] compute_op_last = compute_scale ? 5'd31 : 5'd15;
  wire compute_step_last = compute_inverse && compute_stride ? compute_scale :
                           (compute_step_reg == compute_loge - 3'd1);
  // The forward stride pass starts while the base table is still being built
  wire stage_ready = !compute_stride || compute_scale || (compute_stage <= rounds[compute_ctx_reg]);
  wire issue_fire = compute_busy_reg && !flush && stage_ready;
  wire issue_last = issue_fire && compute_step_last && (compute_op_reg == compute_op_last);
  wire [1:0] issue_mode = compute_scale ? MODE_SCALE : compute_inverse ? MODE_GS : MODE_CT;

  // Lanes take p and mu from lane_p_reg, so a batch of another modulus waits
  // until the butterflies are empty
  reg [WB_LAT-1:0] op_valid_pipe_reg;
  reg lanes_empty_reg;
  wire same_modulus = (p_value[next_ctx] == lane_p_reg) && (mu_value[next_ctx] == lane_mu_reg);
  wire compute_start = !compute_busy_reg && !flush && (compute_seq_reg != load_granted) &&
                       ctx_const[next_ctx] && (next_stride || table_done[next_ctx]) &&
                       (lanes_empty_reg || same_modulus);

  // Operation pipeline: twiddle multiply, butterfly, write-back
  reg [WB_LAT-1:0] op_last_pipe_reg;
  reg [4:0] op_index_pipe_reg[0:WB_LAT-1];
  reg [1:0] op_mode_pipe_reg[0:WB_LAT-1];
  reg [1:0] op_logc_pipe_reg[0:WB_LAT-1];
  reg op_narrow_pipe_reg[0:WB_LAT-1];
  reg op_buffer_pipe_reg[0:WB_LAT-1];
  reg op_copy_pipe_reg[0:WB_LAT-1];
  integer op_stage;

  always @(posedge clk) begin
    op_index_pipe_reg[0]  <= compute_op_reg;
    op_mode_pipe_reg[0]   <= issue_mode;
    op_logc_pipe_reg[0]   <= logc_of(compute_loge);
    op_narrow_pipe_reg[0] <= (compute_loge < LOG_BEAT[2:0]);
    op_buffer_pipe_reg[0] <= compute_seq_reg[0];
    op_copy_pipe_reg[0]   <= compute_step_reg[0];
    for (op_stage = 1; op_stage < WB_LAT; op_stage = op_stage + 1) begin
      op_index_pipe_reg[op_stage]  <= op_index_pipe_reg[op_stage-1];
      op_mode_pipe_reg[op_stage]   <= op_mode_pipe_reg[op_stage-1];
      op_logc_pipe_reg[op_stage]   <= op_logc_pipe_reg[op_stage-1];
      op_narrow_pipe_reg[op_stage] <= op_narrow_pipe_reg[op_stage-1];
      op_buffer_pipe_reg[op_stage] <= op_buffer_pipe_reg[op_stage-1];
      op_copy_pipe_reg[op_stage]   <= op_copy_pipe_reg[op_stage-1];
    end
  end

  // Pipeline taps. A batch counts as read one cycle before its last operand
  // read, because the store that the count releases reads the buffer two
  // cycles after it.
  wire       read_last = op_valid_pipe_reg[TW_LAT-4] && op_last_pipe_reg[TW_LAT-4];
  wire       lanes_valid = op_valid_pipe_reg[TW_LAT-1];
  wire [1:0] lanes_mode = op_mode_pipe_reg[TW_LAT-1];
  wire       lanes_narrow = op_narrow_pipe_reg[TW_LAT-1];
  wire       write_valid_any = op_valid_pipe_reg[WB_LAT-1];
  wire       write_last = op_last_pipe_reg[WB_LAT-1];

  always @(posedge clk) begin
    if (compute_start) begin
      lane_p_reg  <= p_value[next_ctx];
      lane_mu_reg <= mu_value[next_ctx];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      compute_ptr_reg    <= 2'd0;
      compute_seq_reg    <= {SW{1'b0}};
      compute_read_reg   <= {SW{1'b0}};
      compute_done_reg   <= {SW{1'b0}};
      compute_batch_reg  <= {BW{1'b0}};
      compute_busy_reg   <= 1'b0;
      compute_ctx_reg    <= 1'b0;
      compute_second_reg <= 1'b0;
      compute_step_reg   <= 3'd0;
      compute_op_reg     <= 5'd0;
      op_valid_pipe_reg  <= {WB_LAT{1'b0}};
      op_last_pipe_reg   <= {WB_LAT{1'b0}};
      lanes_empty_reg    <= 1'b1;
    end else begin
      op_valid_pipe_reg <= {op_valid_pipe_reg[WB_LAT-2:0], issue_fire};
      op_last_pipe_reg  <= {op_last_pipe_reg[WB_LAT-2:0], issue_last};
      lanes_empty_reg   <= (op_valid_pipe_reg[WB_LAT-2:0] == {(WB_LAT - 1) {1'b0}}) && !issue_fire;
      if (read_last) compute_read_reg <= compute_read_reg + ONE_SEQ;
      if (write_valid_any && write_last) compute_done_reg <= compute_done_reg + ONE_SEQ;
      if (compute_start) begin
        compute_busy_reg   <= 1'b1;
        compute_ctx_reg    <= next_ctx;
        compute_second_reg <= next_second;
        compute_step_reg <= 3'd0;
        compute_op_reg   <= 5'd0;
      end else if (issue_fire) begin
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

      // Kill: stop issuing, the counters clear when quiet
      if (flush) compute_busy_reg <= 1'b0;
      if (clear) begin
        compute_ptr_reg   <= 2'd0;
        compute_seq_reg   <= {SW{1'b0}};
        compute_read_reg  <= {SW{1'b0}};
        compute_done_reg  <= {SW{1'b0}};
        compute_batch_reg <= {BW{1'b0}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table controls
  // --------------------------------------------------------------------------
  // The tables take registers only. A group-scale step needs the contiguous
  // operation of its cycle and the group-scale read the one of the next
  // cycle, so both are decided a cycle early from the sequencer state of the
  // next cycle.
  reg       after_busy;
  reg       after_ctx;
  reg       after_second;
  reg [2:0] after_step;

  always @(*) begin
    after_busy   = compute_busy_reg && !flush;
    after_ctx    = compute_ctx_reg;
    after_second = compute_second_reg;
    after_step   = compute_step_reg;
    if (compute_start) begin
      after_busy   = 1'b1;
      after_ctx    = next_ctx;
      after_second = next_second;
      after_step   = 3'd0;
    end else if (issue_fire && (compute_op_reg == compute_op_last)) begin
      if (compute_step_last) begin
        after_busy = 1'b0;
      end else begin
        after_step = compute_step_reg + 3'd1;
      end
    end
  end

  wire after_inverse = ctx_inverse[after_ctx];
  wire after_stride = after_inverse ? after_second : !after_second;
  wire [2:0] after_loge = group_log(after_stride, logn[after_ctx]);

  // The read looks one operation further, assuming the next cycle issues or
  // starts a batch: the second operation of a starting batch, two on in a
  // running batch, or the first of the batch that the pass list holds next
  // once the sequencer goes idle. A read that no issue follows is harmless,
  // and the tables drop reads until they are built.
  wire batch_end = issue_fire && (compute_op_reg == compute_op_last) && compute_step_last;
  wire [1:0] ahead_ptr = (batch_end && compute_batch_last) ? compute_ptr_reg + 2'd1 : compute_ptr_reg;
  wire ahead_ctx = pass_ctx[ahead_ptr];
  wire ahead_second = pass_second[ahead_ptr];
  wire ahead_inverse = ctx_inverse[ahead_ctx];
  wire ahead_first = !compute_busy_reg || batch_end;
  wire [4:0] later_op = {1'b0, compute_op_reg[3:0]} + 5'd2;
  wire [2:0] later_step = compute_step_reg + {2'b00, later_op[4]};
  wire later_valid = issue_fire && !compute_stride &&
                     !((compute_op_reg == 5'd14) && compute_step_last);

  wire prefetch_next = ahead_first ? (ahead_inverse != ahead_second) : later_valid;
  wire prefetch_ctx_next = ahead_first ? ahead_ctx : compute_ctx_reg;
  wire prefetch_inverse_next = ahead_first ? ahead_inverse : compute_inverse;
  wire [2:0] prefetch_step_next = ahead_first ? 3'd0 : later_step;
  wire [2:0] prefetch_loge_next = group_log(1'b0, logn[prefetch_ctx_next]);

  reg [1:0] issue_reg;
  reg [2:0] issue_loge_reg;
  reg [2:0] issue_stage_reg;
  reg [1:0] prefetch_reg;
  reg [4:0] prefetch_index_reg;
  reg [2:0] prefetch_loge_reg;
  reg [2:0] prefetch_stage_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_reg    <= 2'b00;
      prefetch_reg <= 2'b00;
    end else begin
      issue_reg    <= {2{after_busy && !after_stride}} & {after_ctx, !after_ctx};
      prefetch_reg <= {2{prefetch_next}} & {prefetch_ctx_next, !prefetch_ctx_next};
    end
  end

  always @(posedge clk) begin
    issue_loge_reg <= after_loge;
    issue_stage_reg <= stage_of(after_inverse, after_loge, after_step);
    prefetch_index_reg <= ahead_first ? {4'd0, compute_start} : {1'b0, later_op[3:0]};
    prefetch_loge_reg <= prefetch_loge_next;
    prefetch_stage_reg <= stage_of(prefetch_inverse_next, prefetch_loge_next, prefetch_step_next);
  end

  assign issue          = issue_reg;
  assign issue_index    = compute_op_reg;
  assign issue_loge     = issue_loge_reg;
  assign issue_stage    = issue_stage_reg;
  assign prefetch       = prefetch_reg;
  assign prefetch_index = prefetch_index_reg;
  assign prefetch_loge  = prefetch_loge_reg;
  assign prefetch_stage = prefetch_stage_reg;
  assign compute_seq    = compute_seq_reg;
  assign compute_read   = compute_read_reg;
  assign compute_done   = compute_done_reg;
  assign lanes_empty    = lanes_empty_reg;

  // --------------------------------------------------------------------------
  // Twiddles
  // --------------------------------------------------------------------------
  // The tables send the group scales of an operation from registers a cycle
  // after its issue, so its twiddle controls are delayed to meet them.
  reg twiddle_ctx_reg;
  reg [4:0] twiddle_index_reg;
  reg [2:0] twiddle_loge_reg;
  reg [2:0] twiddle_stage_reg;
  reg twiddle_stride_reg;
  reg twiddle_scale_reg;

  always @(posedge clk) begin
    twiddle_ctx_reg    <= compute_ctx_reg;
    twiddle_index_reg  <= compute_op_reg;
    twiddle_loge_reg   <= compute_loge;
    twiddle_stage_reg  <= compute_stage;
    twiddle_stride_reg <= compute_stride;
    twiddle_scale_reg  <= compute_scale;
  end

  wire [ROW_W-1:0] twiddle;

  bxm_ntt_twiddle #(
      .LANES(LANES)
  ) u_twiddle (
      .clk             (clk),
      .rst             (rst),
      .p               (lane_p_reg),
      .mu              (lane_mu_reg),
      .ninv            (ctx_ninv[twiddle_ctx_reg*MW+:MW]),
      .seeds           (ctx_seeds[twiddle_ctx_reg*SEEDS*MW+:SEEDS*MW]),
      .logn            (logn[twiddle_ctx_reg]),
      .base_table      (base_tables[twiddle_ctx_reg*64*MW+:64*MW]),
      .group_scale_low (group_scales_low[twiddle_ctx_reg*MW+:MW]),
      .group_scale_high(group_scales_high[twiddle_ctx_reg*MW+:MW]),
      .issue_index     (twiddle_index_reg),
      .issue_loge      (twiddle_loge_reg),
      .issue_stage     (twiddle_stage_reg),
      .issue_stride    (twiddle_stride_reg),
      .issue_scale     (twiddle_scale_reg),
      .twiddle         (twiddle)
  );

  // --------------------------------------------------------------------------
  // Buffer reads and writes
  // --------------------------------------------------------------------------
  assign fire = lanes_valid;

  // Rows and banks are worked out a stage early and registered, so the
  // buffer sees registers only. Operands are fetched two cycles ahead of the
  // butterflies, because the parent registers them after the bank select.
  // A stage reads rows that the stage before it wrote, and with E = 128 on
  // 16 lanes the first such read comes in the cycle after the write. The
  // pipeline from buffer read to write-back must not grow without a gap
  // between the stages of a batch.
  wire [4:0] fetch_index = op_index_pipe_reg[TW_LAT-4];
  wire [1:0] fetch_mode = op_mode_pipe_reg[TW_LAT-4];
  wire [2:0] fetch_loge = loge_of_logc(op_logc_pipe_reg[TW_LAT-4]);
  wire [4:0] fetch_half_row = half_row(fetch_index, fetch_loge);
  wire [4:0] fetch_row_a = (fetch_mode == MODE_CT) ? fetch_half_row :
                           (fetch_mode == MODE_GS) ? {fetch_index[3:0], 1'b0} : fetch_index;

  wire [4:0] result_index = op_index_pipe_reg[RESULT_LAT-1];
  wire [1:0] result_mode = op_mode_pipe_reg[RESULT_LAT-1];
  wire [2:0] result_loge = loge_of_logc(op_logc_pipe_reg[RESULT_LAT-1]);
  wire result_narrow = op_narrow_pipe_reg[RESULT_LAT-1];
  wire [4:0] result_half_row = half_row(result_index, result_loge);
  wire [4:0] result_row_a = (result_mode == MODE_GS) ? result_half_row :
                            (result_mode == MODE_CT) ? {result_index[3:0], 1'b0} : result_index;

  reg read_two_reg;
  reg [4:0] read_row_a_reg;
  reg [4:0] read_row_b_reg;
  reg write_two_reg;
  reg write_copy_reg;
  reg [4:0] write_row_a_reg;
  reg [4:0] write_row_b_reg;

  always @(posedge clk) begin
    read_two_reg    <= (fetch_mode != MODE_SCALE);
    read_row_a_reg  <= fetch_row_a;
    read_row_b_reg  <= fetch_row_a + ((fetch_mode == MODE_CT) ? row_step(fetch_loge) : 5'd1);
    write_two_reg   <= (result_mode != MODE_SCALE);
    write_copy_reg  <= !op_copy_pipe_reg[RESULT_LAT-1];
    write_row_a_reg <= result_row_a;
    write_row_b_reg <= result_row_a + ((result_mode == MODE_GS) ? row_step(result_loge) : 5'd1);
  end

  assign read_valid   = op_valid_pipe_reg[TW_LAT-3];
  assign read_two     = read_two_reg;
  assign read_buffer  = op_buffer_pipe_reg[TW_LAT-3];
  assign read_copy    = op_copy_pipe_reg[TW_LAT-3];
  assign read_logc    = op_logc_pipe_reg[TW_LAT-3];
  assign read_row_a   = read_row_a_reg;
  assign read_row_b   = read_row_b_reg;

  // Results of a killed job are dropped by the parent, at the buffer
  assign write_valid  = write_valid_any;
  assign write_two    = write_two_reg;
  assign write_buffer = op_buffer_pipe_reg[WB_LAT-1];
  assign write_copy   = write_copy_reg;
  assign write_logc   = op_logc_pipe_reg[WB_LAT-1];
  assign write_row_a  = write_row_a_reg;
  assign write_row_b  = write_row_b_reg;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] result_data_a;
  wire [ROW_W-1:0] result_data_b;
  reg  [ROW_W-1:0] write_data_a_reg;
  reg  [ROW_W-1:0] write_data_b_reg;

  bxm_ntt_lanes #(
      .LANES(LANES)
  ) u_lanes (
      .clk         (clk),
      .rst         (rst),
      .p           (lane_p_reg),
      .mu          (lane_mu_reg),
      .read_valid  (lanes_valid),
      .read_mode   (lanes_mode),
      .read_narrow (lanes_narrow),
      .read_data_a (read_data_a),
      .read_data_b (read_data_b),
      .twiddle     (twiddle),
      .write_mode  (result_mode),
      .write_narrow(result_narrow),
      .write_data_a(result_data_a),
      .write_data_b(result_data_b)
  );

  // Result rows leave the block from registers, after the lane select
  always @(posedge clk) begin
    write_data_a_reg <= result_data_a;
    write_data_b_reg <= result_data_b;
  end

  assign write_data_a = write_data_a_reg;
  assign write_data_b = write_data_b_reg;

endmodule
