// ============================================================================
// bxm_dma_wr.v : write queue, row buffer and AXI write channels
// ============================================================================
`include "bxm_defs.vh"

module bxm_dma_wr #(
    parameter LANES  = 64,
    parameter AXI_DW = 512
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   kill_valid,
    input  wire                   kill_job,
    input  wire                   srst_req,
    input  wire [            1:0] kill_pending,
    // DMA-out micro-ops
    input  wire                   dout_valid,
    output reg                    dout_ready,
    input  wire [`BXM_DOUT_W-1:0] dout_uop,
    input  wire [          511:0] dout_data,
    output reg                    dout_done,
    // Control writes
    input  wire                   dctl_valid,
    output reg                    dctl_ready,
    input  wire [`BXM_DOUT_W-1:0] dctl_uop,
    input  wire [          511:0] dctl_data,
    output reg                    dctl_done,
    output reg                    dctl_err,
    output reg                    done_job,
    output reg                    done_free,
    // Scratchpad row reads
    output reg                    spr_req_valid,
    input  wire                   spr_req_ready,
    output wire                   spr_req_write,
    output wire                   spr_req_mode,
    output reg                    spr_req_job,
    output reg  [  `BXM_LP_W-1:0] spr_req_lp,
    output reg  [            9:0] spr_req_row,
    output reg  [            1:0] spr_req_logn,
    output wire [   LANES*36-1:0] spr_req_wdata,
    input  wire                   spr_rd_valid,
    input  wire [   LANES*36-1:0] spr_rd_data,
    // AXI4 write channels
    output reg                    m_awvalid,
    input  wire                   m_awready,
    output reg  [            4:0] m_awid,
    output reg  [           39:0] m_awaddr,
    output reg  [            7:0] m_awlen,
    output wire [            2:0] m_awsize,
    output wire [            1:0] m_awburst,
    output reg                    m_wvalid,
    input  wire                   m_wready,
    output reg  [     AXI_DW-1:0] m_wdata,
    output reg  [   AXI_DW/8-1:0] m_wstrb,
    output reg                    m_wlast,
    input  wire                   m_bvalid,
    output reg                    m_bready,
    input  wire [            4:0] m_bid,
    input  wire [            1:0] m_bresp,
    // Result CRC and write errors
    output reg                    crc_push,
    input  wire [            2:0] crc_count,
    input  wire [            1:0] crc_busy,
    output reg                    crc_push_job,
    output reg  [           31:0] crc_push_value,
    output reg  [           31:0] crc_push_after,
    output reg                    err_valid,
    output reg                    err_job,
    output reg  [            1:0] job_busy,
    output reg                    idle
);

  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam integer BEAT_LOG = $clog2(BEAT_BYTES);
  localparam integer WORDS = AXI_DW / 64;
  localparam integer ROW_BEATS = LANES / WORDS;
  localparam integer ROW_W = LANES * 36;
  localparam integer ROW_LOG = $clog2(LANES * 8);
  localparam integer ROW_DEPTH = 8;
  localparam integer BEAT_IDX_W = (ROW_BEATS <= 2) ? 1 : $clog2(ROW_BEATS);
  localparam integer ROW_BEAT_LAST_I = ROW_BEATS - 1;
  localparam [BEAT_IDX_W-1:0] ROW_BEAT_LAST = ROW_BEAT_LAST_I[BEAT_IDX_W-1:0];
  localparam integer READY_W = $clog2(ROW_DEPTH * ROW_BEATS) + 1;
  localparam [READY_W-1:0] ROW_BEATS_V = ROW_BEATS[READY_W-1:0];
  localparam [23:0] HDR_BYTES = 24'd64;
  localparam [23:0] CPL_BYTES = BEAT_BYTES[23:0];
  localparam integer IDS = 32;
  localparam integer BURST_W = 45;
  localparam integer HDR_LEN_I = 64 / BEAT_BYTES - 1;
  localparam [3:0] HDR_LEN = HDR_LEN_I[3:0];
  localparam integer LANE16_W = (BEAT_BYTES / 16 <= 2) ? 1 : $clog2(BEAT_BYTES / 16);

  assign m_awsize      = BEAT_LOG[2:0];
  assign m_awburst     = 2'b01;
  assign spr_req_write = 1'b0;
  assign spr_req_mode  = `BXM_SPAD_ROW;
  assign spr_req_wdata = {ROW_W{1'b0}};

  // The kill of this cycle is decoded here rather than in the parent, so no
  // logic sits on both sides of the kill pins.
  wire [1:0] kill_now = {kill_valid && kill_job, kill_valid && !kill_job};
  wire [1:0] kill_mask = kill_pending | kill_now | {2{srst_req}};

  // ==========================================================================
  // Front: the micro-op being issued
  // ==========================================================================
  reg front_valid_reg;
  reg [1:0] front_kind_reg;
  reg front_job_reg;
  reg [8:0] front_lp_reg;
  reg [1:0] front_logn_reg;
  reg [31:0] front_after_reg;
  reg front_seed_reg;
  reg [9:0] front_rows_reg;
  reg [9:0] front_row_reg;
  reg [1:0] front_lane_reg;
  reg flush_reg;
  reg inline_valid_reg;
  reg [511:0] inline_reg;

  wire [1:0] in_kind = dout_uop[`BXM_DOUT_KIND];
  wire in_job = dout_uop[`BXM_DOUT_JOB];
  wire [39:0] in_addr = dout_uop[`BXM_DOUT_ADDR];
  wire [23:0] in_bytes = dout_uop[`BXM_DOUT_BYTES];
  wire in_body = (in_kind == `BXM_DOUT_BODYLP);
  wire in_cpl = (in_kind == `BXM_DOUT_CPL);

  wire accept = dout_valid && dout_ready && !kill_mask[in_job];

  wire front_body = (front_kind_reg == `BXM_DOUT_BODYLP);
  wire front_kill = front_valid_reg && kill_mask[front_job_reg];

  // ==========================================================================
  // Control front: one header or completion, ahead of body bursts
  // ==========================================================================
  reg ctl_valid_reg;
  reg ctl_issued_reg;
  reg ctl_job_reg;
  reg ctl_free_reg;
  reg [1:0] ctl_kind_reg;
  reg [39:0] ctl_addr_reg;
  reg [511:0] ctl_data_reg;

  wire [1:0] ctl_in_kind = dctl_uop[`BXM_DOUT_KIND];
  wire ctl_in_job = dctl_uop[`BXM_DOUT_JOB];
  wire ctl_in_free = dctl_uop[`BXM_DOUT_FREE];
  wire ctl_cpl = (ctl_kind_reg == `BXM_DOUT_CPL);

  wire ctl_accept = dctl_valid && dctl_ready && (ctl_in_free || !kill_mask[ctl_in_job]);
  wire ctl_kill = ctl_valid_reg && !ctl_issued_reg && !ctl_free_reg && kill_mask[ctl_job_reg];

  // Burst splitting
  wire split_valid;
  wire split_take;
  wire [39:0] split_addr;
  wire [3:0] split_len;
  wire split_first;
  wire split_last;
  wire [39:0] split_req_addr = in_cpl ? {in_addr[39:BEAT_LOG], {BEAT_LOG{1'b0}}} : in_addr;
  wire [23:0] split_req_bytes = in_body ? in_bytes : (in_cpl ? CPL_BYTES : HDR_BYTES);

  // The front is free exactly when the splitter is
  /* verilator lint_off PINCONNECTEMPTY */
  bxm_dma_split #(
      .AXI_DW(AXI_DW)
  ) u_split (
      .clk        (clk),
      .rst        (rst),
      .req_valid  (accept),
      .req_ready  (),
      .req_addr   (split_req_addr),
      .req_bytes  (split_req_bytes),
      .abort      (front_kill),
      .burst_valid(split_valid),
      .burst_take (split_take),
      .burst_addr (split_addr),
      .burst_len  (split_len),
      .burst_first(split_first),
      .burst_last (split_last)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Row buffer
  // ==========================================================================
  reg [2:0] row_wr_ptr_reg;
  reg [2:0] row_rd_ptr_reg;
  reg [3:0] rows_alloc_reg;
  reg [3:0] rows_stored_reg;
  reg [3:0] rows_flight_reg;
  reg [READY_W-1:0] beats_ready_reg;
  reg fetch_busy_reg;
  reg next_valid_reg;
  reg current_valid_reg;
  reg [ROW_W-1:0] current_row_reg;
  reg [ROW_W-1:0] next_row_reg;
  reg [BEAT_IDX_W-1:0] row_beat_reg;
  wire [ROW_W-1:0] ram_rdata;

  wire row_request = front_valid_reg && !front_kill && front_body && (front_rows_reg != 10'd0) && (!spr_req_valid || spr_req_ready)
      && (rows_alloc_reg != ROW_DEPTH[3:0]);
  wire row_fetch = !next_valid_reg && !fetch_busy_reg && (rows_stored_reg != 4'd0) && !spr_rd_valid;

  bxm_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_DEPTH)
  ) u_rows (
      .clk  (clk),
      .en   (spr_rd_valid || row_fetch),
      .we   (spr_rd_valid),
      .addr (spr_rd_valid ? row_wr_ptr_reg : row_rd_ptr_reg),
      .wdata(spr_rd_data),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Burst issue
  // ==========================================================================
  reg [IDS-1:0] id_busy_reg;
  reg [IDS-1:0] id_done_reg;
  reg [IDS-1:0] id_err_reg;
  reg [IDS-1:0] id_job_reg;
  reg [IDS-1:0] id_first_reg;
  reg [IDS-1:0] id_last_reg;
  reg [IDS-1:0] id_ctl_reg;
  reg [IDS-1:0] id_free_reg;
  reg [4:0] id_alloc_reg;
  reg [4:0] id_retire_reg;

  wire burst_ready;
  wire burst_valid;
  wire burst_pop;
  wire [BURST_W-1:0] burst_out;

  wire [READY_W-1:0] split_beats = {{(READY_W - 4) {1'b0}}, split_len} + 1'b1;
  wire data_ready = !front_body || (beats_ready_reg >= split_beats);
  wire aw_free = !m_awvalid || m_awready;
  wire id_free = !id_busy_reg[id_alloc_reg];
  wire [2:0] bursts_queued;

  // A control write goes out at the next burst boundary. Body bursts are held
  // to one queued behind the burst on W, so the control burst never waits for
  // the W beats of more than two body bursts.
  wire ctl_take = ctl_valid_reg && !ctl_issued_reg && !ctl_kill && aw_free && id_free && burst_ready;
  wire body_room = !front_body || (bursts_queued <= 3'd1);

  assign split_take = front_valid_reg && !front_kill && split_valid && data_ready && body_room && aw_free && id_free
      && burst_ready && !ctl_take;

  wire issue = ctl_take || split_take;

  wire [BURST_W-1:0] burst_in = ctl_take ? {
    32'd0,
    1'b0,
    ctl_kind_reg,
    1'b1,
    1'b1,
    ctl_job_reg,
    1'b1,
    ctl_addr_reg[5:4],
    ctl_cpl ? 4'd0 : HDR_LEN
  } : {
    front_after_reg,
    front_seed_reg,
    front_kind_reg,
    split_first,
    split_last,
    front_job_reg,
    1'b0,
    front_lane_reg,
    split_len
  };

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(4)
  ) u_bursts (
      .clk      (clk),
      .rst      (rst),
      .in_valid (issue),
      .in_ready (burst_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_out),
      .count    (bursts_queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [3:0] burst_len = burst_out[3:0];
  wire [1:0] burst_lane = burst_out[5:4];
  wire burst_ctl = burst_out[6];
  wire burst_job = burst_out[7];
  wire burst_last = burst_out[8];
  wire burst_first = burst_out[9];
  wire [1:0] burst_kind = burst_out[11:10];
  wire burst_inline = (burst_kind != `BXM_DOUT_BODYLP);
  wire burst_seed = burst_out[12];
  wire [31:0] burst_after = burst_out[44:13];

  // Both error codes count alike, the narrow bus has two completion lanes, and a
  // control write needs only its job, kind and address
  /* verilator lint_off UNUSEDSIGNAL */
  wire        unused_ok = ^{dout_uop[`BXM_DOUT_W-1:`BXM_DOUT_FIRST+1], m_bresp[0], burst_lane, dctl_uop[`BXM_DOUT_LP],
                            dctl_uop[`BXM_DOUT_LOGN], dctl_uop[`BXM_DOUT_BYTES], dctl_uop[`BXM_DOUT_AFTER],
                            dctl_uop[`BXM_DOUT_W-1:`BXM_DOUT_FIRST]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Front and row request state
  wire flush_end = flush_reg && !spr_req_valid && (rows_flight_reg == 4'd0) && !burst_valid && !fetch_busy_reg;
  wire inline_sent = burst_pop && burst_inline && !burst_ctl;

  reg front_valid_next;
  reg flush_next;
  reg inline_valid_next;
  always @(*) begin
    front_valid_next  = front_valid_reg;
    flush_next        = flush_reg;
    inline_valid_next = inline_valid_reg;
    if (accept) begin
      front_valid_next  = 1'b1;
      inline_valid_next = !in_body;
    end else if (front_kill) begin
      front_valid_next = 1'b0;
      flush_next       = front_body;
      if (!front_body) begin
        inline_valid_next = 1'b0;
      end
    end else if (split_take && split_last) begin
      front_valid_next = 1'b0;
    end
    if (flush_end) begin
      flush_next = 1'b0;
    end
    if (inline_sent) begin
      inline_valid_next = 1'b0;
    end
  end

  // The parent holds the ready low in reset, because this register leaves
  // reset high for the first free cycle
  always @(posedge clk) begin
    if (rst) begin
      front_valid_reg  <= 1'b0;
      flush_reg        <= 1'b0;
      inline_valid_reg <= 1'b0;
      dout_ready       <= 1'b1;
      spr_req_valid    <= 1'b0;
      front_rows_reg   <= 10'd0;
    end else begin
      front_valid_reg  <= front_valid_next;
      flush_reg        <= flush_next;
      inline_valid_reg <= inline_valid_next;
      dout_ready       <= !front_valid_next && !flush_next && !inline_valid_next;

      if (accept) begin
        front_rows_reg <= in_body ? in_bytes[ROW_LOG+9:ROW_LOG] : 10'd0;
      end

      if (row_request) begin
        spr_req_valid  <= 1'b1;
        front_rows_reg <= front_rows_reg - 10'd1;
      end else if (spr_req_ready) begin
        spr_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      front_kind_reg  <= in_kind;
      front_job_reg   <= in_job;
      front_lp_reg    <= dout_uop[`BXM_DOUT_LP];
      front_logn_reg  <= dout_uop[`BXM_DOUT_LOGN];
      front_after_reg <= dout_uop[`BXM_DOUT_AFTER];
      front_seed_reg  <= dout_uop[`BXM_DOUT_FIRST];
      front_row_reg   <= 10'd0;
      front_lane_reg  <= in_cpl ? in_addr[5:4] : 2'd0;
    end else if (row_request) begin
      front_row_reg <= front_row_reg + 10'd1;
    end
    if (accept && !in_body) begin
      inline_reg <= dout_data;
    end
    if (row_request) begin
      spr_req_job  <= front_job_reg;
      spr_req_lp   <= front_lp_reg;
      spr_req_row  <= front_row_reg;
      spr_req_logn <= front_logn_reg;
    end
  end

  // Control front state
  wire ctl_end = ctl_kill || (burst_pop && burst_ctl);

  always @(posedge clk) begin
    if (rst) begin
      ctl_valid_reg  <= 1'b0;
      ctl_issued_reg <= 1'b0;
      dctl_ready     <= 1'b1;
    end else if (ctl_accept) begin
      ctl_valid_reg  <= 1'b1;
      ctl_issued_reg <= 1'b0;
      dctl_ready     <= 1'b0;
    end else if (ctl_end) begin
      ctl_valid_reg <= 1'b0;
      dctl_ready    <= 1'b1;
    end else if (ctl_take) begin
      ctl_issued_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ctl_accept) begin
      ctl_job_reg  <= ctl_in_job;
      ctl_free_reg <= ctl_in_free;
      ctl_kind_reg <= ctl_in_kind;
      ctl_addr_reg <= dctl_uop[`BXM_DOUT_ADDR];
      ctl_data_reg <= dctl_data;
    end
  end

  // AW register
  always @(posedge clk) begin
    if (rst) begin
      m_awvalid <= 1'b0;
    end else if (issue) begin
      m_awvalid <= 1'b1;
    end else if (m_awready) begin
      m_awvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ctl_take) begin
      m_awid   <= id_alloc_reg;
      m_awaddr <= ctl_cpl ? {ctl_addr_reg[39:BEAT_LOG], {BEAT_LOG{1'b0}}} : ctl_addr_reg;
      m_awlen  <= ctl_cpl ? 8'd0 : {4'd0, HDR_LEN};
    end else if (split_take) begin
      m_awid   <= id_alloc_reg;
      m_awaddr <= split_addr;
      m_awlen  <= {4'd0, split_len};
    end
  end

  // ==========================================================================
  // W channel
  // ==========================================================================

  reg [3:0] w_beat_reg;
  reg crc_valid_reg;
  reg crc_first_reg;
  reg crc_last_reg;
  reg crc_seed_reg;
  reg crc_job_reg;
  reg [31:0] crc_after_reg;
  reg [31:0] crc_run_reg;

  wire w_end = (w_beat_reg == burst_len);
  wire w_crc_last = !burst_inline && burst_last && w_end;
  wire crc_room = ({1'b0, crc_count} + {3'd0, crc_valid_reg && crc_last_reg} + {3'd0, crc_push}) < 4'd3;
  wire        w_load = burst_valid && (!m_wvalid || m_wready) && (burst_inline || current_valid_reg)
      && (!w_crc_last || crc_room);
  wire row_done = w_load && !burst_inline && (row_beat_reg == ROW_BEAT_LAST);
  wire promote = next_valid_reg && (!current_valid_reg || row_done);

  assign burst_pop = w_load && w_end;

  // Beat data
  wire [511:0] inline_data = burst_ctl ? ctl_data_reg : inline_reg;
  reg [AXI_DW-1:0] beat_data;
  reg [AXI_DW/8-1:0] beat_strb;
  integer word;
  integer lane;
  always @(*) begin
    beat_data = {AXI_DW{1'b0}};
    beat_strb = {(AXI_DW / 8) {1'b1}};
    word      = 0;
    lane      = 0;
    if (burst_kind == `BXM_DOUT_BODYLP) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        beat_data[word*64+:36] = current_row_reg[(row_beat_reg*WORDS+word)*36+:36];
      end
    end else if (burst_kind == `BXM_DOUT_CPL) begin
      beat_strb = {(AXI_DW / 8) {1'b0}};
      for (lane = 0; lane < BEAT_BYTES / 16; lane = lane + 1) begin
        if (burst_lane[LANE16_W-1:0] == lane[LANE16_W-1:0]) begin
          beat_data[lane*128+:128] = inline_data[127:0];
          beat_strb[lane*16+:16]   = 16'hFFFF;
        end
      end
    end else begin
      beat_data = inline_data[w_beat_reg[0]*AXI_DW+:AXI_DW];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_wvalid      <= 1'b0;
      w_beat_reg    <= 4'd0;
      crc_valid_reg <= 1'b0;
    end else begin
      if (w_load) begin
        m_wvalid   <= 1'b1;
        w_beat_reg <= w_end ? 4'd0 : w_beat_reg + 4'd1;
      end else if (m_wready) begin
        m_wvalid <= 1'b0;
      end
      crc_valid_reg <= w_load && !burst_inline;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      m_wdata       <= beat_data;
      m_wstrb       <= beat_strb;
      m_wlast       <= w_end;
      crc_first_reg <= burst_first && (w_beat_reg == 4'd0);
      crc_last_reg  <= burst_last && w_end;
      crc_seed_reg  <= burst_seed;
      crc_job_reg   <= burst_job;
      crc_after_reg <= burst_after;
    end
  end

  // Result CRC over the beats as sent
  wire [31:0] crc_prior = crc_first_reg ? (crc_seed_reg ? 32'hFFFF_FFFF : 32'd0) : crc_run_reg;
  wire [31:0] crc_next;

  bxm_crc32c_step #(
      .DW(AXI_DW)
  ) u_crc_step (
      .crc_in (crc_prior),
      .data   (m_wdata),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    if (crc_valid_reg) begin
      crc_run_reg <= crc_next;
    end
  end

  // Transfer CRC out of a register
  always @(posedge clk) begin
    if (rst) begin
      crc_push <= 1'b0;
    end else begin
      crc_push <= crc_valid_reg && crc_last_reg;
    end
  end

  always @(posedge clk) begin
    if (crc_valid_reg && crc_last_reg) begin
      crc_push_job   <= crc_job_reg;
      crc_push_value <= crc_next;
      crc_push_after <= crc_after_reg;
    end
  end

  // ==========================================================================
  // Row buffer state
  // ==========================================================================
  always @(posedge clk) begin
    if (rst || flush_end) begin
      row_wr_ptr_reg  <= 3'd0;
      row_rd_ptr_reg  <= 3'd0;
      rows_alloc_reg  <= 4'd0;
      rows_stored_reg <= 4'd0;
      beats_ready_reg <= {READY_W{1'b0}};
      fetch_busy_reg  <= 1'b0;
      next_valid_reg  <= 1'b0;
      current_valid_reg   <= 1'b0;
      row_beat_reg    <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (spr_rd_valid) begin
        row_wr_ptr_reg <= row_wr_ptr_reg + 3'd1;
      end
      if (row_fetch) begin
        row_rd_ptr_reg <= row_rd_ptr_reg + 3'd1;
      end
      rows_alloc_reg <= rows_alloc_reg + {3'd0, row_request} - {3'd0, row_done};
      rows_stored_reg <= rows_stored_reg + {3'd0, spr_rd_valid} - {3'd0, row_fetch};
      beats_ready_reg <= beats_ready_reg + (spr_rd_valid ? ROW_BEATS_V : {READY_W{1'b0}})
          - ((split_take && front_body) ? split_beats : {READY_W{1'b0}});
      fetch_busy_reg <= row_fetch;
      if (fetch_busy_reg) begin
        next_valid_reg <= 1'b1;
      end else if (promote) begin
        next_valid_reg <= 1'b0;
      end
      if (promote) begin
        current_valid_reg <= 1'b1;
      end else if (row_done) begin
        current_valid_reg <= 1'b0;
      end
      if (w_load && !burst_inline) begin
        row_beat_reg <= (row_beat_reg == ROW_BEAT_LAST) ? {BEAT_IDX_W{1'b0}} : row_beat_reg + 1'b1;
      end
    end
  end

  // The fetched row is taken off the RAM output at once, because a row
  // write that follows destroys it on the macros
  always @(posedge clk) begin
    if (fetch_busy_reg) begin
      next_row_reg <= ram_rdata;
    end
    if (promote) begin
      current_row_reg <= next_row_reg;
    end
  end

  // Rows requested and not yet returned
  always @(posedge clk) begin
    if (rst) begin
      rows_flight_reg <= 4'd0;
    end else begin
      rows_flight_reg <= rows_flight_reg + {3'd0, row_request} - {3'd0, spr_rd_valid};
    end
  end

  // ==========================================================================
  // Write responses, retired in issue order
  // ==========================================================================
  // The last burst of a body transfer retires only once every CRC report of
  // its job is out of the shifter. Its done lets the header go, and the header
  // takes the result CRC as the check unit holds it at that point.
  wire retire_job = id_job_reg[id_retire_reg];
  wire [1:0] crc_local = {crc_valid_reg && crc_job_reg, crc_valid_reg && !crc_job_reg}
      | {crc_push && crc_push_job, crc_push && !crc_push_job};
  wire crc_wait = id_last_reg[id_retire_reg] && !id_ctl_reg[id_retire_reg] && (crc_busy[retire_job] || crc_local[retire_job]);
  wire retire = id_busy_reg[id_retire_reg] && id_done_reg[id_retire_reg] && !crc_wait;
  wire retire_err = id_err_reg[id_retire_reg];
  wire retire_ctl = id_ctl_reg[id_retire_reg];
  wire retire_free = id_free_reg[id_retire_reg];
  reg err_seen_reg;
  wire err_prior = id_first_reg[id_retire_reg] ? 1'b0 : err_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      id_busy_reg   <= {IDS{1'b0}};
      id_done_reg   <= {IDS{1'b0}};
      id_alloc_reg  <= 5'd0;
      id_retire_reg <= 5'd0;
      m_bready      <= 1'b0;
      err_seen_reg  <= 1'b0;
    end else begin
      m_bready <= 1'b1;
      if (issue) begin
        id_busy_reg[id_alloc_reg] <= 1'b1;
        id_done_reg[id_alloc_reg] <= 1'b0;
        id_alloc_reg              <= id_alloc_reg + 5'd1;
      end
      if (m_bvalid && m_bready) begin
        id_done_reg[m_bid] <= 1'b1;
      end
      if (retire) begin
        id_busy_reg[id_retire_reg] <= 1'b0;
        id_retire_reg              <= id_retire_reg + 5'd1;
      end
      if (retire && !retire_ctl) begin
        err_seen_reg <= err_prior || retire_err;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_take) begin
      id_job_reg[id_alloc_reg]   <= ctl_job_reg;
      id_first_reg[id_alloc_reg] <= 1'b1;
      id_last_reg[id_alloc_reg]  <= 1'b1;
      id_ctl_reg[id_alloc_reg]   <= 1'b1;
      id_free_reg[id_alloc_reg]  <= ctl_free_reg;
    end else if (split_take) begin
      id_job_reg[id_alloc_reg]   <= front_job_reg;
      id_first_reg[id_alloc_reg] <= split_first;
      id_last_reg[id_alloc_reg]  <= split_last;
      id_ctl_reg[id_alloc_reg]   <= 1'b0;
      id_free_reg[id_alloc_reg]  <= 1'b0;
    end
    if (m_bvalid && m_bready) begin
      id_err_reg[m_bid] <= m_bresp[1];
    end
  end

  // Dones and errors out of registers
  // The parent drops a done whose job is killed in the cycle it leaves here.
  // A rejected command's completion belongs to no job, so its error goes
  // back with its done pulse.
  wire retire_body_done = retire && !retire_ctl && id_last_reg[id_retire_reg] && !kill_mask[retire_job];
  wire retire_ctl_done = retire && retire_ctl && (retire_free || !kill_mask[retire_job]);

  always @(posedge clk) begin
    if (rst) begin
      dout_done <= 1'b0;
      dctl_done <= 1'b0;
      dctl_err  <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      dout_done <= retire_body_done;
      dctl_done <= retire_ctl_done;
      dctl_err  <= retire_ctl_done && retire_err;
      err_valid <= retire && retire_err && !err_prior && !retire_free && !kill_pending[retire_job];
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      done_job  <= retire_job;
      done_free <= retire_free;
      err_job   <= retire_job;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  reg [1:0] id_job_busy;
  integer id;
  always @(*) begin
    id_job_busy = 2'b00;
    for (id = 0; id < IDS; id = id + 1) begin
      if (id_busy_reg[id] && !id_free_reg[id]) begin
        id_job_busy[id_job_reg[id]] = 1'b1;
      end
    end
  end

  wire [1:0] busy_now;
  assign busy_now[0] = id_job_busy[0] || (front_valid_reg && !front_job_reg) || (ctl_valid_reg && !ctl_free_reg && !ctl_job_reg)
      || flush_reg || crc_local[0];
  assign busy_now[1] = id_job_busy[1] || (front_valid_reg && front_job_reg) || (ctl_valid_reg && !ctl_free_reg && ctl_job_reg)
      || flush_reg || crc_local[1];
  wire [1:0] busy_new = {accept && in_job, accept && !in_job}
      | {ctl_accept && !ctl_in_free && ctl_in_job, ctl_accept && !ctl_in_free && !ctl_in_job};
  wire idle_now = (id_busy_reg == {IDS{1'b0}}) && !m_awvalid && !m_wvalid && !burst_valid;

  // Status is sent a cycle late, with the work taken this cycle added, so a
  // job never reads as idle while it still holds anything here
  always @(posedge clk) begin
    if (rst) begin
      job_busy <= 2'b00;
      idle     <= 1'b1;
    end else begin
      job_busy <= busy_now | busy_new;
      idle     <= idle_now && !issue;
    end
  end

endmodule
