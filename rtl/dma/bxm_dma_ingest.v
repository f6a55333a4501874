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
    // DMA-in micro-ops
    input  wire                  din_uop_push,
    input  wire [`BXM_DIN_W-1:0] din_uop_in,
    output wire                  din_uop_ready,
    output wire                  din_done,
    // Key-stream requests
    input  wire                  ks_request_push,
    input  wire                  ks_request_job,
    input  wire [          31:0] ks_request_after,
    input  wire                  ks_request_first,
    input  wire [ `BXM_MI_W-1:0] ks_request_mi,
    output wire                  ks_request_ready,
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
    output wire                  ks_valid,
    input  wire                  ks_ready,
    output wire [    AXI_DW-1:0] ks_data,
    output wire                  ks_last,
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
    output wire                  crc_push,
    input  wire [           2:0] crc_count,
    output wire                  crc_push_job,
    output wire [           1:0] crc_push_body,
    output wire [          31:0] crc_push_value,
    output wire [          31:0] crc_push_after,
    output wire                  err_valid,
    output wire                  err_job,
    output wire [           1:0] job_busy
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

  // ==========================================================================
  // Micro-op and request queues
  // ==========================================================================
  wire                    din_uop_valid;
  wire                    din_uop_pop;
  wire [  `BXM_DIN_W-1:0] din_head;
  wire                    ks_request_valid;
  wire                    ks_request_pop;
  wire [KS_REQUEST_W-1:0] ks_head;

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_fifo #(
      .WIDTH(`BXM_DIN_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_din_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (din_uop_push),
      .in_ready (din_uop_ready),
      .in_data  (din_uop_in),
      .out_valid(din_uop_valid),
      .out_ready(din_uop_pop),
      .out_data (din_head),
      .count    ()
  );

  bxm_fifo #(
      .WIDTH(KS_REQUEST_W),
      .DEPTH(KS_QUEUE_DEPTH)
  ) u_ks_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (ks_request_push),
      .in_ready (ks_request_ready),
      .in_data  ({ks_request_mi, ks_request_first, ks_request_after, ks_request_job}),
      .out_valid(ks_request_valid),
      .out_ready(ks_request_pop),
      .out_data (ks_head),
      .count    ()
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
  reg ks_hold_reg;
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

  wire din_uop_dead = din_uop_valid && kill_pending[din_job];
  wire ks_request_dead = ks_request_valid && kill_pending[ks_job];
  wire din_beat_dead = din_beat_valid && kill_pending[din_beat_job];
  wire ks_beat_dead = ks_beat_valid && kill_pending[ks_beat_job];

  wire din_end = din_beat_last && din_beat_end;
  wire ks_end = ks_beat_last && ks_beat_end;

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
  // A din end beat waits while a key end beat is on offer. The key beat then keeps
  // its CRC slot and is never withdrawn for lack of room.
  wire crc_room = ({1'b0, crc_count} + {3'd0, crc_push}) < 4'd3;
  wire ks_avail = ks_beat_valid && !ks_beat_dead && ks_request_valid && !ks_request_dead && (!ks_end || crc_room);
  wire din_crc_ok = !din_body_lp || !din_end || (crc_room && !(ks_avail && ks_end));

  wire din_avail = din_beat_valid && !din_beat_dead && din_uop_valid && !din_uop_dead && !done_wait
      && !(row_end && row_full) && din_crc_ok;

  // A key beat already offered keeps the bus until it is taken
  assign ks_valid = ks_avail && (ks_hold_reg || !(din_avail && prefer_din_reg));
  assign ks_data  = ks_beat_data;
  assign ks_last  = ks_end;

  wire ks_take = ks_valid && ks_ready;
  wire din_take = din_avail && !ks_take;

  assign din_beat_ready = din_take || din_beat_dead;
  assign ks_beat_ready  = ks_take || ks_beat_dead;
  assign din_uop_pop    = din_uop_dead || (din_take && din_end);
  assign ks_request_pop = ks_request_dead || (ks_take && ks_end);

  // Selection state
  always @(posedge clk) begin
    if (rst) begin
      din_mid_reg    <= 1'b0;
      ks_mid_reg     <= 1'b0;
      fill_reg       <= {FILL_W{1'b0}};
      ks_hold_reg    <= 1'b0;
      prefer_din_reg <= 1'b0;
    end else begin
      ks_hold_reg <= ks_valid && !ks_ready;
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

      if (ks_take) begin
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
      ing_data        <= ks_beat_data;
      ing_hdr         <= 1'b0;
      ing_job         <= ks_job;
      ing_body        <= `BXM_BODY_KEY;
      ing_mi          <= ks_head[KS_REQUEST_W-1:KS_FIRST+1];
      ing_first       <= !ks_mid_reg;
      ing_last        <= ks_end;
      bus_key_reg     <= 1'b1;
      bus_body_reg    <= 1'b1;
      bus_first_reg   <= !ks_mid_reg;
      bus_last_reg    <= ks_end;
      bus_err_reg     <= ks_beat_err;
      bus_seed_reg    <= ks_head[KS_FIRST];
      bus_row_end_reg <= 1'b0;
      bus_after_reg   <= ks_head[KS_FIRST-1:1];
    end else begin
      ing_data        <= din_beat_data;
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
      bus_err_reg     <= din_beat_err;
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

  assign crc_push       = bus_valid_reg && bus_body_reg && bus_last_reg;
  assign crc_push_job   = ing_job;
  assign crc_push_body  = ing_body;
  assign crc_push_value = crc_next;
  assign crc_push_after = bus_after_reg;

  // One error report per transfer
  reg  din_err_seen_reg;
  reg  ks_err_seen_reg;
  wire err_seen = bus_first_reg ? 1'b0 : (bus_key_reg ? ks_err_seen_reg : din_err_seen_reg);

  assign err_valid = bus_valid_reg && bus_err_reg && !err_seen;
  assign err_job   = ing_job;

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
  assign din_done = (header_done && !kill_pending[ing_job]) || (body_done && !kill_pending[spw_req_job]);

  // ==========================================================================
  // Per-job occupancy
  // ==========================================================================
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
            + {4'd0, din_uop_push && din_uop_ready && (din_uop_in[`BXM_DIN_JOB] == job[0])}
            - {4'd0, din_uop_pop && (din_job == job[0])};
        ks_count_reg[job] <= ks_count_reg[job] + {5'd0, ks_request_push && ks_request_ready && (ks_request_job == job[0])}
            - {5'd0, ks_request_pop && (ks_job == job[0])};
      end
    end
  end

  assign job_busy[0] = (din_count_reg[0] != 5'd0) || (ks_count_reg[0] != 6'd0) || (bus_valid_reg && !ing_job)
      || (rows_job_reg[0] != 2'd0);
  assign job_busy[1] = (din_count_reg[1] != 5'd0) || (ks_count_reg[1] != 6'd0) || (bus_valid_reg && ing_job)
      || (rows_job_reg[1] != 2'd0);

endmodule
