// ============================================================================
// bxm_dma_ingest.v : ingest bus, key stream hand-off and row assembly
// ============================================================================
`include "bxm_defs.vh"

module bxm_dma_ingest #(
    parameter LANES  = 64,
    parameter AXI_DW = 512
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [           1:0] kill_pending,
    input  wire                  srst_req,
    // DMA-in micro-ops
    input  wire                  din_uop_push,
    input  wire [`BXM_DIN_W-1:0] din_uop_in,
    output reg                   din_uop_ready,
    output reg                   din_done,
    output reg                   din_done_job,
    // Key-stream requests
    input  wire                  ks_request_push,
    input  wire                  ks_request_job,
    input  wire [          31:0] ks_request_after,
    input  wire                  ks_request_first,
    input  wire [ `BXM_MI_W-1:0] ks_request_mi,
    output reg                   ks_request_ready,
    // Ingest reorder buffer
    input  wire                  din_beat_valid,
    output wire                  din_beat_ready,
    input  wire [    AXI_DW-1:0] din_beat_data,
    input  wire                  din_beat_err,
    input  wire                  din_beat_last,
    input  wire                  din_beat_job,
    input  wire                  din_beat_end,
    // Key-stream reorder buffer
    input  wire                  ks_beat_valid,
    output wire                  ks_beat_ready,
    input  wire [    AXI_DW-1:0] ks_beat_data,
    input  wire                  ks_beat_err,
    input  wire                  ks_beat_last,
    input  wire                  ks_beat_job,
    input  wire                  ks_beat_end,
    // Key-stream consumer
    output reg                   ks_valid,
    input  wire                  ks_ready,
    output reg  [    AXI_DW-1:0] ks_data,
    output reg                   ks_last,
    // Ingest bus
    output reg                   ing_valid,
    output reg  [    AXI_DW-1:0] ing_data,
    output reg                   ing_hdr,
    output reg                   ing_job,
    output reg  [           1:0] ing_body,
    output reg  [           4:0] ing_mi,
    output reg                   ing_first,
    output reg                   ing_last,
    // Scratchpad row writes
    output wire                  spw_req_valid,
    input  wire                  spw_req_ready,
    output wire                  spw_req_write,
    output wire                  spw_req_mode,
    output wire                  spw_req_job,
    output wire [ `BXM_LP_W-1:0] spw_req_lp,
    output wire [           9:0] spw_req_row,
    output wire [           1:0] spw_req_logn,
    output wire [  LANES*36-1:0] spw_req_wdata,
    // Transfer CRC and bus errors
    output reg                   crc_push,
    input  wire [           2:0] crc_count,
    output reg                   crc_push_job,
    output reg  [           1:0] crc_push_body,
    output reg  [          31:0] crc_push_value,
    output reg  [          31:0] crc_push_after,
    output reg                   err_valid,
    output reg                   err_job,
    output reg  [           1:0] job_busy
);

  localparam integer WORDS = AXI_DW / 64;
  localparam integer ROW_BEATS = LANES / WORDS;
  localparam integer ROW_W = LANES * 36;
  localparam integer FILL_W = (ROW_BEATS <= 2) ? 1 : $clog2(ROW_BEATS);
  localparam integer FILL_LAST_I = ROW_BEATS - 1;
  localparam [FILL_W-1:0] FILL_LAST = FILL_LAST_I[FILL_W-1:0];
  localparam integer PART_W = WORDS * 36;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer KS_QUEUE_DEPTH = 32;
  localparam integer KS_REQUEST_W = 39;
  localparam integer KS_FIRST = 33;
  localparam integer ROW_ITEM_W = ROW_W + `BXM_LP_W + 14;
  localparam integer ROW_QUEUE = 3;
  localparam integer BEAT_W = AXI_DW + 4;
  localparam integer QUEUE_OPEN_I = QUEUE_DEPTH - 1;
  localparam integer KS_QUEUE_OPEN_I = KS_QUEUE_DEPTH - 1;
  localparam [4:0] QUEUE_OPEN = QUEUE_OPEN_I[4:0];
  localparam [5:0] KS_QUEUE_OPEN = KS_QUEUE_OPEN_I[5:0];

  // A software reset drops both jobs
  wire [       1:0] drop = kill_pending | {2{srst_req}};

  // ==========================================================================
  // Beat buffers at the pins
  // ==========================================================================
  // Each stream has two entries behind a registered ready, so the pool's
  // output register can send a beat in every cycle.
  wire [       1:0] beat_in_valid = {ks_beat_valid, din_beat_valid};
  wire [BEAT_W-1:0] beat_in                                         [0:1];
  wire [       1:0] beat_pop;
  wire [       1:0] beat_have;
  wire [       1:0] beat_jobs                                       [0:1];
  wire [BEAT_W-1:0] beat_head                                       [0:1];
  reg  [       1:0] beat_ready_reg;

  assign beat_in[0]     = {din_beat_end, din_beat_job, din_beat_last, din_beat_err, din_beat_data};
  assign beat_in[1]     = {ks_beat_end, ks_beat_job, ks_beat_last, ks_beat_err, ks_beat_data};
  assign din_beat_ready = beat_ready_reg[0];
  assign ks_beat_ready  = beat_ready_reg[1];

  genvar stream;
  generate
    for (stream = 0; stream < 2; stream = stream + 1) begin : g_beat
      reg  [BEAT_W-1:0] entry_reg                                                        [0:1];
      reg               rd_ptr_reg;
      reg               wr_ptr_reg;
      reg  [       1:0] count_reg;
      wire              push = beat_in_valid[stream] && beat_ready_reg[stream];
      wire [       1:0] count_next = count_reg + {1'b0, push} - {1'b0, beat_pop[stream]};

      always @(posedge clk) begin
        if (rst) begin
          rd_ptr_reg             <= 1'b0;
          wr_ptr_reg             <= 1'b0;
          count_reg              <= 2'd0;
          beat_ready_reg[stream] <= 1'b1;
        end else begin
          rd_ptr_reg             <= rd_ptr_reg ^ beat_pop[stream];
          wr_ptr_reg             <= wr_ptr_reg ^ push;
          count_reg              <= count_next;
          beat_ready_reg[stream] <= (count_next != 2'd2);
        end
      end

      always @(posedge clk) begin
        if (push) begin
          entry_reg[wr_ptr_reg] <= beat_in[stream];
        end
      end

      // Jobs of the entries held, for the kill acknowledge
      wire [1:0] entry_job = {entry_reg[1][AXI_DW+2], entry_reg[0][AXI_DW+2]};
      wire [1:0] entry_live = (count_reg == 2'd2) ? 2'b11 : ((count_reg == 2'd1) ? (rd_ptr_reg ? 2'b10 : 2'b01) : 2'b00);

      assign beat_jobs[stream] = {|(entry_live & entry_job), |(entry_live & ~entry_job)};
      assign beat_have[stream] = (count_reg != 2'd0);
      assign beat_head[stream] = entry_reg[rd_ptr_reg];
    end
  endgenerate

  // Buffer heads
  wire din_buffer_valid = beat_have[0];
  wire [AXI_DW-1:0] din_buffer_data = beat_head[0][AXI_DW-1:0];
  wire din_buffer_err = beat_head[0][AXI_DW];
  wire din_buffer_last = beat_head[0][AXI_DW+1];
  wire din_buffer_job = beat_head[0][AXI_DW+2];
  wire din_buffer_end = beat_head[0][AXI_DW+3];

  wire ks_buffer_valid = beat_have[1];
  wire [AXI_DW-1:0] ks_buffer_data = beat_head[1][AXI_DW-1:0];
  wire ks_buffer_err = beat_head[1][AXI_DW];
  wire ks_buffer_last = beat_head[1][AXI_DW+1];
  wire ks_buffer_job = beat_head[1][AXI_DW+2];
  wire ks_buffer_end = beat_head[1][AXI_DW+3];

  // ==========================================================================
  // Micro-op and request queues
  // ==========================================================================
  wire din_uop_valid;
  wire din_uop_pop;
  wire [`BXM_DIN_W-1:0] din_head;
  wire [4:0] din_queued;
  wire ks_request_valid;
  wire ks_request_pop;
  wire [KS_REQUEST_W-1:0] ks_head;
  wire [5:0] ks_queued;

  // The parent registers each push, so a ready leaves room for the push in
  // flight as well as the one it allows
  wire [4:0] din_queued_next = din_queued + {4'd0, din_uop_push} - {4'd0, din_uop_pop};
  wire [5:0] ks_queued_next = ks_queued + {5'd0, ks_request_push} - {5'd0, ks_request_pop};

  always @(posedge clk) begin
    if (rst) begin
      din_uop_ready    <= 1'b0;
      ks_request_ready <= 1'b0;
    end else begin
      din_uop_ready    <= (din_queued_next < QUEUE_OPEN);
      ks_request_ready <= (ks_queued_next < KS_QUEUE_OPEN);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_fifo #(
      .WIDTH(`BXM_DIN_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_din_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (din_uop_push),
      .in_ready (),
      .in_data  (din_uop_in),
      .out_valid(din_uop_valid),
      .out_ready(din_uop_pop),
      .out_data (din_head),
      .count    (din_queued)
  );

  bxm_fifo #(
      .WIDTH(KS_REQUEST_W),
      .DEPTH(KS_QUEUE_DEPTH)
  ) u_ks_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (ks_request_push),
      .in_ready (),
      .in_data  ({ks_request_mi, ks_request_first, ks_request_after, ks_request_job}),
      .out_valid(ks_request_valid),
      .out_ready(ks_request_pop),
      .out_data (ks_head),
      .count    (ks_queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Address and length only matter to the splitter
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 unused_ok = ^{din_head[`BXM_DIN_W-1:`BXM_DIN_FIRST+1], din_head[`BXM_DIN_BYTES],
                                     din_head[`BXM_DIN_ADDR]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire din_job = din_head[`BXM_DIN_JOB];
  wire din_body_lp = (din_head[`BXM_DIN_KIND] == `BXM_DIN_BODYLP);
  wire ks_job = ks_head[0];

  // Entries per job, for the kill acknowledge
  reg [4:0] din_count_reg[0:1];
  reg [5:0] ks_count_reg[0:1];

  // ==========================================================================
  // Beat selection
  // ==========================================================================
  reg din_mid_reg;
  reg ks_mid_reg;
  reg [FILL_W-1:0] fill_reg;
  reg prefer_din_reg;

  // Bus stage
  reg bus_valid_reg;
  reg bus_key_reg;
  reg bus_body_reg;
  reg bus_first_reg;
  reg bus_last_reg;
  reg bus_err_reg;
  reg bus_seed_reg;
  reg bus_row_end_reg;
  reg [31:0] bus_after_reg;

  // Row assembly
  reg row_job_reg;
  reg [`BXM_LP_W-1:0] row_lp_reg;
  reg [1:0] row_logn_reg;
  reg [ROW_W-PART_W-1:0] fill_row_reg;

  wire din_uop_dead = din_uop_valid && drop[din_job];
  wire ks_request_dead = ks_request_valid && drop[ks_job];
  wire din_beat_dead = din_buffer_valid && drop[din_buffer_job];
  wire ks_beat_dead = ks_buffer_valid && drop[ks_buffer_job];

  wire din_end = din_buffer_last && din_buffer_end;
  wire ks_end = ks_buffer_last && ks_buffer_end;

  // Room for the row, the done order and the CRC result
  // A header waits for the last row of the body ahead of it, so that din_done
  // stays in micro-op order.
  wire [2:0] rows_queued;
  reg [1:0] last_rows_reg;
  wire row_end = din_body_lp && (fill_reg == FILL_LAST);
  wire row_in_bus = bus_valid_reg && !bus_key_reg && bus_body_reg && bus_row_end_reg;
  wire row_full = (rows_queued + {2'd0, row_in_bus}) >= ROW_QUEUE[2:0];
  wire done_wait = !din_body_lp && ((bus_valid_reg && !bus_key_reg && bus_last_reg && bus_body_reg)
      || (last_rows_reg != 2'd0));

  // Key register sideband
  reg ks_out_job_reg;
  reg ks_out_err_reg;
  reg ks_out_first_reg;
  reg ks_out_seed_reg;
  reg [KS_REQUEST_W-1:KS_FIRST+1] ks_out_mi_reg;
  reg [31:0] ks_out_after_reg;

  // A key end beat takes its CRC slot when it enters the key register, since
  // the consumer can take it in any later cycle. Its slot stays counted until
  // the report is pushed, and a din end beat may not take the same slot.
  wire bus_crc_end = bus_valid_reg && bus_body_reg && bus_last_reg;
  wire [3:0] crc_held = {1'b0, crc_count} + {3'd0, bus_crc_end} + {3'd0, crc_push} + {3'd0, ks_valid && ks_last};
  wire crc_room = crc_held < 4'd3;

  wire ks_out_free = !ks_valid || ks_ready || drop[ks_out_job_reg];
  wire ks_avail = ks_buffer_valid && !ks_beat_dead && ks_request_valid && !ks_request_dead && (!ks_end || crc_room);
  wire din_avail_beat = din_buffer_valid && !din_beat_dead && din_uop_valid && !din_uop_dead && !done_wait
      && !(row_end && row_full);

  // Key beats move into the key register and alternate with din beats while
  // both wait, and the bus carries a key beat when the consumer takes it
  wire ks_move = ks_avail && ks_out_free && !(din_avail_beat && prefer_din_reg);
  wire ks_take = ks_valid && ks_ready && !drop[ks_out_job_reg];
  wire din_crc_ok = !din_body_lp || !din_end || (crc_room && !(ks_move && ks_end));
  wire din_avail = din_avail_beat && din_crc_ok;
  wire din_take = din_avail && !ks_take;

  assign beat_pop[0]    = din_take || din_beat_dead;
  assign beat_pop[1]    = ks_move || ks_beat_dead;
  assign din_uop_pop    = din_uop_dead || (din_take && din_end);
  assign ks_request_pop = ks_request_dead || (ks_move && ks_end);

  // Key register toward the consumer
  always @(posedge clk) begin
    if (rst) begin
      ks_valid <= 1'b0;
    end else if (ks_move) begin
      ks_valid <= 1'b1;
    end else if (ks_out_free) begin
      ks_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ks_move) begin
      ks_data          <= ks_buffer_data;
      ks_last          <= ks_end;
      ks_out_job_reg   <= ks_job;
      ks_out_err_reg   <= ks_buffer_err;
      ks_out_first_reg <= !ks_mid_reg;
      ks_out_seed_reg  <= ks_head[KS_FIRST];
      ks_out_mi_reg    <= ks_head[KS_REQUEST_W-1:KS_FIRST+1];
      ks_out_after_reg <= ks_head[KS_FIRST-1:1];
    end
  end

  // Selection state
  always @(posedge clk) begin
    if (rst) begin
      din_mid_reg    <= 1'b0;
      ks_mid_reg     <= 1'b0;
      fill_reg       <= {FILL_W{1'b0}};
      prefer_din_reg <= 1'b0;
    end else begin
      if (ks_take) begin
        prefer_din_reg <= 1'b1;
      end else if (din_take) begin
        prefer_din_reg <= 1'b0;
      end

      if (din_take) begin
        din_mid_reg <= !din_end;
        if (din_body_lp) begin
          fill_reg <= (fill_reg == FILL_LAST) ? {FILL_W{1'b0}} : fill_reg + 1'b1;
        end
      end else if (din_uop_dead) begin
        din_mid_reg <= 1'b0;
        fill_reg    <= {FILL_W{1'b0}};
      end

      if (ks_move) begin
        ks_mid_reg <= !ks_end;
      end else if (ks_request_dead) begin
        ks_mid_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ingest bus stage, CRC and row fill
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      ing_valid     <= 1'b0;
      bus_valid_reg <= 1'b0;
    end else begin
      ing_valid     <= ks_take || din_take;
      bus_valid_reg <= ks_take || din_take;
    end
  end

  always @(posedge clk) begin
    if (ks_take) begin
      ing_data        <= ks_data;
      ing_hdr         <= 1'b0;
      ing_job         <= ks_out_job_reg;
      ing_body        <= `BXM_BODY_KEY;
      ing_mi          <= ks_out_mi_reg;
      ing_first       <= ks_out_first_reg;
      ing_last        <= ks_last;
      bus_key_reg     <= 1'b1;
      bus_body_reg    <= 1'b1;
      bus_first_reg   <= ks_out_first_reg;
      bus_last_reg    <= ks_last;
      bus_err_reg     <= ks_out_err_reg;
      bus_seed_reg    <= ks_out_seed_reg;
      bus_row_end_reg <= 1'b0;
      bus_after_reg   <= ks_out_after_reg;
    end else begin
      ing_data        <= din_buffer_data;
      ing_hdr         <= !din_body_lp;
      ing_job         <= din_job;
      ing_body        <= din_head[`BXM_DIN_BODY];
      ing_mi          <= din_head[`BXM_DIN_MI];
      ing_first       <= !din_mid_reg;
      ing_last        <= din_end;
      bus_key_reg     <= 1'b0;
      bus_body_reg    <= din_body_lp;
      bus_first_reg   <= !din_mid_reg;
      bus_last_reg    <= din_end;
      bus_err_reg     <= din_buffer_err;
      bus_seed_reg    <= din_head[`BXM_DIN_FIRST];
      bus_row_end_reg <= row_end;
      bus_after_reg   <= din_head[`BXM_DIN_AFTER];
    end
    if (din_take && !din_mid_reg) begin
      row_job_reg  <= din_job;
      row_lp_reg   <= din_head[`BXM_DIN_LP];
      row_logn_reg <= din_head[`BXM_DIN_LOGN];
    end
  end

  // Running CRC, one per stream
  reg [31:0] crc_din_reg;
  reg [31:0] crc_key_reg;
  wire [31:0] crc_prior = bus_first_reg ? (bus_seed_reg ? 32'hFFFF_FFFF : 32'd0) : (bus_key_reg ? crc_key_reg : crc_din_reg);
  wire [31:0] crc_next;

  bxm_crc32c_step #(
      .DW(AXI_DW)
  ) u_crc_step (
      .crc_in (crc_prior),
      .data   (ing_data),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    if (bus_valid_reg && bus_body_reg) begin
      if (bus_key_reg) begin
        crc_key_reg <= crc_next;
      end else begin
        crc_din_reg <= crc_next;
      end
    end
  end

  // Transfer CRC and bus errors out of registers
  reg  din_err_seen_reg;
  reg  ks_err_seen_reg;
  wire err_seen = bus_first_reg ? 1'b0 : (bus_key_reg ? ks_err_seen_reg : din_err_seen_reg);

  always @(posedge clk) begin
    if (rst) begin
      crc_push  <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      crc_push  <= bus_crc_end;
      err_valid <= bus_valid_reg && bus_err_reg && !err_seen;
    end
  end

  always @(posedge clk) begin
    if (bus_crc_end) begin
      crc_push_job   <= ing_job;
      crc_push_body  <= ing_body;
      crc_push_value <= crc_next;
      crc_push_after <= bus_after_reg;
    end
    if (bus_valid_reg) begin
      err_job <= ing_job;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      din_err_seen_reg <= 1'b0;
      ks_err_seen_reg  <= 1'b0;
    end else if (bus_valid_reg) begin
      if (bus_key_reg) begin
        ks_err_seen_reg <= err_seen || bus_err_reg;
      end else begin
        din_err_seen_reg <= err_seen || bus_err_reg;
      end
    end
  end

  // Row fill, low 36 bits of each word
  wire [WORDS*36-1:0] packed_beat;
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_pack
      assign packed_beat[word*36+:36] = ing_data[word*64+:36];
    end
  endgenerate

  reg [FILL_W-1:0] bus_fill_reg;
  always @(posedge clk) begin
    if (din_take) begin
      bus_fill_reg <= fill_reg;
    end
  end

  integer part;
  always @(posedge clk) begin
    if (bus_valid_reg && bus_body_reg && !bus_key_reg) begin
      for (part = 0; part < ROW_BEATS - 1; part = part + 1) begin
        if (bus_fill_reg == part[FILL_W-1:0]) begin
          fill_row_reg[part*PART_W+:PART_W] <= packed_beat;
        end
      end
    end
  end

  // ==========================================================================
  // Row queue and done
  // ==========================================================================
  wire [ROW_W-1:0] full_row = {packed_beat, fill_row_reg};
  wire [ROW_ITEM_W-1:0] row_item;
  wire row_pop = spw_req_valid && spw_req_ready;
  wire row_last = row_item[ROW_ITEM_W-1];

  reg [9:0] row_count_reg;
  wire [9:0] row_base = bus_first_reg ? 10'd0 : row_count_reg;

  assign spw_req_write = 1'b1;
  assign spw_req_mode  = `BXM_SPAD_ROW;

  // Three rows of room keep the bus moving while the scratchpad grant waits
  /* verilator lint_off PINCONNECTEMPTY */
  bxm_fifo_ram #(
      .WIDTH(ROW_ITEM_W),
      .DEPTH(ROW_QUEUE)
  ) u_rows (
      .clk      (clk),
      .rst      (rst),
      .in_valid (row_in_bus),
      .in_ready (),
      .in_data  ({bus_last_reg, row_job_reg, row_logn_reg, row_base, row_lp_reg, full_row}),
      .out_valid(spw_req_valid),
      .out_ready(spw_req_ready),
      .out_data (row_item),
      .count    (rows_queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign spw_req_wdata = row_item[ROW_W-1:0];
  assign spw_req_lp    = row_item[ROW_W+:`BXM_LP_W];
  assign spw_req_row   = row_item[ROW_W+`BXM_LP_W+:10];
  assign spw_req_logn  = row_item[ROW_W+`BXM_LP_W+10+:2];
  assign spw_req_job   = row_item[ROW_W+`BXM_LP_W+12];

  // Rows per job and last rows in the queue
  reg [1:0] rows_job_reg[0:1];
  integer row_job;
  always @(posedge clk) begin
    if (rst) begin
      row_count_reg   <= 10'd0;
      last_rows_reg   <= 2'd0;
      rows_job_reg[0] <= 2'd0;
      rows_job_reg[1] <= 2'd0;
    end else begin
      if (bus_valid_reg && !bus_key_reg && bus_body_reg) begin
        row_count_reg <= row_base + {9'd0, bus_row_end_reg};
      end
      last_rows_reg <= last_rows_reg + {1'b0, row_in_bus && bus_last_reg} - {1'b0, row_pop && row_last};
      for (row_job = 0; row_job < 2; row_job = row_job + 1) begin
        rows_job_reg[row_job] <= rows_job_reg[row_job] + {1'b0, row_in_bus && (row_job_reg == row_job[0])}
            - {1'b0, row_pop && (spw_req_job == row_job[0])};
      end
    end
  end

  wire header_done = bus_valid_reg && !bus_key_reg && !bus_body_reg && bus_last_reg;
  wire body_done = row_pop && row_last;

  // The parent drops a done whose job is killed in the cycle it leaves here
  always @(posedge clk) begin
    if (rst) begin
      din_done <= 1'b0;
    end else begin
      din_done <= (header_done && !kill_pending[ing_job]) || (body_done && !kill_pending[spw_req_job]);
    end
  end

  always @(posedge clk) begin
    din_done_job <= header_done ? ing_job : spw_req_job;
  end

  // ==========================================================================
  // Per-job occupancy
  // ==========================================================================
  // Counted as the queues take them, on every push, because the parent
  // pushes only on a ready it has already seen
  integer job;
  always @(posedge clk) begin
    if (rst) begin
      din_count_reg[0] <= 5'd0;
      din_count_reg[1] <= 5'd0;
      ks_count_reg[0]  <= 6'd0;
      ks_count_reg[1]  <= 6'd0;
    end else begin
      for (job = 0; job < 2; job = job + 1) begin
        din_count_reg[job] <= din_count_reg[job]
            + {4'd0, din_uop_push && (din_uop_in[`BXM_DIN_JOB] == job[0])}
            - {4'd0, din_uop_pop && (din_job == job[0])};
        ks_count_reg[job] <= ks_count_reg[job] + {5'd0, ks_request_push && (ks_request_job == job[0])}
            - {5'd0, ks_request_pop && (ks_job == job[0])};
      end
    end
  end

  // Status is sent a cycle late, with the pushes and beats taken this cycle
  // added, so a job never reads as idle while it still holds anything here
  reg [1:0] busy_now;
  reg [1:0] busy_new;
  integer busy_job;
  always @(*) begin
    for (busy_job = 0; busy_job < 2; busy_job = busy_job + 1) begin
      busy_now[busy_job] = (din_count_reg[busy_job] != 5'd0) || (ks_count_reg[busy_job] != 6'd0)
          || (bus_valid_reg && (ing_job == busy_job[0])) || (rows_job_reg[busy_job] != 2'd0)
          || (ks_valid && (ks_out_job_reg == busy_job[0])) || (crc_push && (crc_push_job == busy_job[0]))
          || beat_jobs[0][busy_job] || beat_jobs[1][busy_job];
      busy_new[busy_job] = (din_uop_push && (din_uop_in[`BXM_DIN_JOB] == busy_job[0]))
          || (ks_request_push && (ks_request_job == busy_job[0]))
          || (din_beat_valid && beat_ready_reg[0] && (din_beat_job == busy_job[0]))
          || (ks_beat_valid && beat_ready_reg[1] && (ks_beat_job == busy_job[0]));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      job_busy <= 2'b00;
    end else begin
      job_busy <= busy_now | busy_new;
    end
  end

endmodule
