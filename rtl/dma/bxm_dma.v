// ============================================================================
// bxm_dma.v : AXI4 master with per-client reorder buffers
// ============================================================================
`include "bxm_defs.vh"

module bxm_dma #(
    parameter LANES    = 64,
    parameter AXI_DW   = 512,
    parameter LOGN_MAX = 14,
    parameter LMAX     = 8
) (
    input  wire                   clk,
    input  wire                   rst,
    // Command fetch
    input  wire                   f_req_valid,
    output wire                   f_req_ready,
    input  wire [           39:0] f_req_addr,
    input  wire [           23:0] f_req_bytes,
    output wire                   f_rsp_valid,
    output wire [     AXI_DW-1:0] f_rsp_data,
    output wire                   f_rsp_last,
    output wire                   f_rsp_err,
    // Slot load
    input  wire                   sl_req_valid,
    output wire                   sl_req_ready,
    input  wire [           39:0] sl_req_addr,
    input  wire [           23:0] sl_req_bytes,
    output wire                   sl_rsp_valid,
    output wire [     AXI_DW-1:0] sl_rsp_data,
    output wire                   sl_rsp_last,
    output wire                   sl_rsp_err,
    // Ingest queue
    input  wire                   din_valid,
    output wire                   din_ready,
    input  wire [ `BXM_DIN_W-1:0] din_uop,
    output wire                   din_done,
    output wire                   ing_valid,
    output wire [     AXI_DW-1:0] ing_data,
    output wire                   ing_hdr,
    output wire                   ing_job,
    output wire [            1:0] ing_body,
    output wire [            4:0] ing_mi,
    output wire                   ing_first,
    output wire                   ing_last,
    // Key stream
    input  wire                   ks_req_valid,
    output wire                   ks_req_ready,
    input  wire                   ks_req_job,
    input  wire [           39:0] ks_req_addr,
    input  wire [           23:0] ks_req_bytes,
    input  wire [           31:0] ks_req_after,
    input  wire                   ks_req_first,
    input  wire [  `BXM_MI_W-1:0] ks_req_mi,
    output wire                   ks_valid,
    input  wire                   ks_ready,
    output wire [     AXI_DW-1:0] ks_data,
    output wire                   ks_last,
    // Write queue
    input  wire                   dout_valid,
    output wire                   dout_ready,
    input  wire [`BXM_DOUT_W-1:0] dout_uop,
    input  wire [          511:0] dout_data,
    output wire                   dout_done,
    // Control write queue
    input  wire                   dctl_valid,
    output wire                   dctl_ready,
    input  wire [`BXM_DOUT_W-1:0] dctl_uop,
    input  wire [          511:0] dctl_data,
    output wire                   dctl_done,
    output wire                   dctl_err,
    // Scratchpad port for ingest rows
    output wire                   spw_req_valid,
    input  wire                   spw_req_ready,
    output wire                   spw_req_write,
    output wire                   spw_req_mode,
    output wire                   spw_req_job,
    output wire [  `BXM_LP_W-1:0] spw_req_lp,
    output wire [            9:0] spw_req_row,
    output wire [            1:0] spw_req_logn,
    output wire [   LANES*36-1:0] spw_req_wdata,
    // Scratchpad port for write-back rows
    output wire                   spr_req_valid,
    input  wire                   spr_req_ready,
    output wire                   spr_req_write,
    output wire                   spr_req_mode,
    output wire                   spr_req_job,
    output wire [  `BXM_LP_W-1:0] spr_req_lp,
    output wire [            9:0] spr_req_row,
    output wire [            1:0] spr_req_logn,
    output wire [   LANES*36-1:0] spr_req_wdata,
    input  wire                   spr_rd_valid,
    input  wire [   LANES*36-1:0] spr_rd_data,
    // CRC, errors and kill
    output wire                   crc_valid,
    output wire                   crc_job,
    output wire [            1:0] crc_body,
    output wire [           31:0] crc_value,
    output reg                    dma_err_valid,
    output reg                    dma_err_job,
    input  wire                   kill_valid,
    input  wire                   kill_job,
    output reg                    kill_ack,
    input  wire                   srst_req,
    output wire                   dma_idle,
    // AXI4 master
    output wire                   m_awvalid,
    input  wire                   m_awready,
    output wire [            4:0] m_awid,
    output wire [           39:0] m_awaddr,
    output wire [            7:0] m_awlen,
    output wire [            2:0] m_awsize,
    output wire [            1:0] m_awburst,
    output wire                   m_wvalid,
    input  wire                   m_wready,
    output wire [     AXI_DW-1:0] m_wdata,
    output wire [   AXI_DW/8-1:0] m_wstrb,
    output wire                   m_wlast,
    input  wire                   m_bvalid,
    output wire                   m_bready,
    input  wire [            4:0] m_bid,
    input  wire [            1:0] m_bresp,
    output wire                   m_arvalid,
    input  wire                   m_arready,
    output reg  [            4:0] m_arid,
    output reg  [           39:0] m_araddr,
    output reg  [            7:0] m_arlen,
    output wire [            2:0] m_arsize,
    output wire [            1:0] m_arburst,
    input  wire                   m_rvalid,
    output wire                   m_rready,
    input  wire [            4:0] m_rid,
    input  wire [     AXI_DW-1:0] m_rdata,
    input  wire [            1:0] m_rresp,
    input  wire                   m_rlast
);

  // --------------------------------------------------------------------------
  // Read ID shares
  // --------------------------------------------------------------------------
  // Ingest and the key stream draw from one pool of 28 IDs. Each holds at most
  // 14 while the other has a burst waiting and at most 22 while the other is
  // quiet, which keeps one beat per cycle at 200 cycles of read latency.
  localparam integer CLIENTS = 4;
  localparam integer INGEST = 0;
  localparam integer KEYS = 1;
  localparam integer FETCH = 2;
  localparam integer SLOT_LOAD = 3;

  localparam integer POOL_IDS = 28;
  localparam integer POOL_SHARE = 14;
  localparam integer POOL_FLOOR = 6;
  localparam integer FETCH_IDS = 2;
  localparam integer SLOT_IDS = 2;

  localparam [4:0] FETCH_BASE = 5'd28;
  localparam [4:0] SLOT_BASE = 5'd30;

  localparam integer BEAT_LOG = $clog2(AXI_DW / 8);
  localparam integer CRC_DEPTH = 4;

  // A key at the largest N and limb count is the longest body, so every
  // byte count after a transfer fits in CRC_COUNT_W bits
  localparam integer KEY_BYTES = (LMAX + 1) * LMAX * 16 * (1 << LOGN_MAX);
  localparam integer CRC_COUNT_W = $clog2(KEY_BYTES);

  // ==========================================================================
  // Kill tracking
  // ==========================================================================
  reg  [1:0] kill_pending_reg;
  wire [1:0] kill_now = {kill_valid && kill_job, kill_valid && !kill_job};
  wire [1:0] kill_mask = kill_pending_reg | kill_now;

  // A software reset holds back the new bursts of both jobs at once, because
  // their kills are sent one at a time. The ingest block also drops both
  // jobs, since an entry of the job killed second can head it and wait for
  // beats that are no longer read, which would hold up the first kill.
  wire [1:0] stop_mask = kill_mask | {2{srst_req}};
  wire [1:0] job_busy;
  wire [1:0] ack_ready = kill_pending_reg & ~job_busy;
  wire [1:0] ack_now = ack_ready[0] ? 2'b01 : ack_ready;

  always @(posedge clk) begin
    if (rst) begin
      kill_pending_reg <= 2'b00;
      kill_ack         <= 1'b0;
    end else begin
      kill_pending_reg <= (kill_pending_reg & ~ack_now) | kill_now;
      kill_ack         <= (ack_now != 2'b00);
    end
  end

  // ==========================================================================
  // Request splitters
  // ==========================================================================
  wire [CLIENTS-1:0] split_valid;
  wire [CLIENTS-1:0] split_take;
  wire [CLIENTS-1:0] split_last;
  wire [       39:0] split_addr                         [0:CLIENTS-1];
  wire [        3:0] split_len                          [0:CLIENTS-1];
  wire [CLIENTS-1:0] split_abort;
  wire [CLIENTS-1:0] split_req_valid;
  wire [CLIENTS-1:0] split_req_ready;
  wire [       39:0] split_req_addr                     [0:CLIENTS-1];
  wire [       23:0] split_req_bytes                    [0:CLIENTS-1];

  // Ingest and key-stream front ends
  wire               din_uop_ready;
  wire               ks_request_ready;

  wire               din_job_in = din_uop[`BXM_DIN_JOB];
  assign din_ready = split_req_ready[INGEST] && din_uop_ready && !rst;
  wire din_take = din_valid && din_ready && !stop_mask[din_job_in];

  assign ks_req_ready = split_req_ready[KEYS] && ks_request_ready && !rst;
  wire                  ks_take = ks_req_valid && ks_req_ready && !stop_mask[ks_req_job];

  // Push registers toward ingest
  reg                   din_push_reg;
  reg  [`BXM_DIN_W-1:0] din_push_uop_reg;
  reg                   ks_push_reg;
  reg                   ks_push_job_reg;
  reg  [          31:0] ks_push_after_reg;
  reg                   ks_push_first_reg;
  reg  [ `BXM_MI_W-1:0] ks_push_mi_reg;

  // Job of the transfer each splitter holds, loaded on the same take
  wire                  din_job = din_push_uop_reg[`BXM_DIN_JOB];
  wire                  ks_job = ks_push_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      din_push_reg <= 1'b0;
      ks_push_reg  <= 1'b0;
    end else begin
      din_push_reg <= din_take;
      ks_push_reg  <= ks_take;
    end
  end

  always @(posedge clk) begin
    if (din_take) begin
      din_push_uop_reg <= din_uop;
    end
    if (ks_take) begin
      ks_push_job_reg   <= ks_req_job;
      ks_push_after_reg <= ks_req_after;
      ks_push_first_reg <= ks_req_first;
      ks_push_mi_reg    <= ks_req_mi;
    end
  end

  assign split_req_valid[INGEST]    = din_take;
  assign split_req_addr[INGEST]     = din_uop[`BXM_DIN_ADDR];
  assign split_req_bytes[INGEST]    = din_uop[`BXM_DIN_BYTES];
  assign split_abort[INGEST]        = stop_mask[din_job];

  assign split_req_valid[KEYS]      = ks_take;
  assign split_req_addr[KEYS]       = ks_req_addr;
  assign split_req_bytes[KEYS]      = ks_req_bytes;
  assign split_abort[KEYS]          = stop_mask[ks_job];

  assign split_req_valid[FETCH]     = f_req_valid;
  assign split_req_addr[FETCH]      = f_req_addr;
  assign split_req_bytes[FETCH]     = f_req_bytes;
  assign split_abort[FETCH]         = 1'b0;
  assign f_req_ready                = split_req_ready[FETCH] && !rst;

  assign split_req_valid[SLOT_LOAD] = sl_req_valid;
  assign split_req_addr[SLOT_LOAD]  = sl_req_addr;
  assign split_req_bytes[SLOT_LOAD] = sl_req_bytes;
  assign split_abort[SLOT_LOAD]     = srst_req;
  assign sl_req_ready               = split_req_ready[SLOT_LOAD] && !rst;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_split
      /* verilator lint_off PINCONNECTEMPTY */
      bxm_dma_split #(
          .AXI_DW(AXI_DW)
      ) u_split (
          .clk        (clk),
          .rst        (rst),
          .req_valid  (split_req_valid[client]),
          .req_ready  (split_req_ready[client]),
          .req_addr   (split_req_addr[client]),
          .req_bytes  (split_req_bytes[client]),
          .abort      (split_abort[client]),
          .burst_valid(split_valid[client]),
          .burst_take (split_take[client]),
          .burst_addr (split_addr[client]),
          .burst_len  (split_len[client]),
          .burst_first(),
          .burst_last (split_last[client])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // ==========================================================================
  // Read address arbitration
  // ==========================================================================
  wire [CLIENTS-1:0] rob_alloc_ready;
  wire [        4:0] rob_alloc_id                          [0:CLIENTS-1];
  wire [CLIENTS-1:0] request;
  reg  [CLIENTS-1:0] grant;
  reg  [        1:0] turn_reg;

  // The pool takes a grant a cycle after it is made, so no pool grant
  // follows another directly
  reg  [        1:0] pool_alloc_reg;
  wire               pool_hold = (pool_alloc_reg != 2'b00);

  assign request = split_valid & rob_alloc_ready & ~{srst_req, 1'b0, stop_mask[ks_job] || pool_hold,
                                                     stop_mask[din_job] || pool_hold};

  // The AXI4 valid and ready outputs are low in every reset cycle, the first
  // one included, so they leave their flops through a gate on rst
  reg  ar_valid_reg;
  reg  r_ready_reg;
  wire ar_free = !m_arvalid || m_arready;

  assign m_arvalid = ar_valid_reg && !rst;
  assign m_rready  = r_ready_reg && !rst;

  // Round-robin from the client after the last grant
  integer offset;
  reg [1:0] pick;
  always @(*) begin
    grant = {CLIENTS{1'b0}};
    for (offset = CLIENTS; offset >= 1; offset = offset - 1) begin
      pick = turn_reg + offset[1:0];
      if (request[pick] && ar_free) begin
        grant = {CLIENTS{1'b0}};
        grant[pick] = 1'b1;
      end
    end
  end

  assign split_take = grant;

  reg [4:0] grant_id;
  reg [39:0] grant_addr;
  reg [3:0] grant_len;
  reg [1:0] grant_index;
  integer index;
  always @(*) begin
    grant_id    = 5'd0;
    grant_addr  = 40'd0;
    grant_len   = 4'd0;
    grant_index = 2'd0;
    for (index = 0; index < CLIENTS; index = index + 1) begin
      if (grant[index]) begin
        grant_id    = rob_alloc_id[index];
        grant_addr  = split_addr[index];
        grant_len   = split_len[index];
        grant_index = index[1:0];
      end
    end
  end

  assign m_arsize  = BEAT_LOG[2:0];
  assign m_arburst = 2'b01;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
      turn_reg     <= 2'd0;
    end else begin
      if (grant != {CLIENTS{1'b0}}) begin
        ar_valid_reg <= 1'b1;
        turn_reg     <= grant_index;
      end else if (m_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant != {CLIENTS{1'b0}}) begin
      m_arid   <= grant_id;
      m_araddr <= grant_addr;
      m_arlen  <= {4'd0, grant_len};
    end
  end

  // ==========================================================================
  // Read data input register and routing
  // ==========================================================================
  reg              r_valid_reg;
  reg [       4:0] r_id_reg;
  reg [AXI_DW-1:0] r_data_reg;
  reg              r_pool_reg;
  reg              r_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_ready_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_pool_reg  <= 1'b0;
    end else begin
      r_ready_reg <= 1'b1;
      r_valid_reg <= m_rvalid && m_rready;
      r_pool_reg  <= m_rvalid && m_rready && (m_rid < FETCH_BASE);
    end
  end

  always @(posedge clk) begin
    if (m_rvalid && m_rready) begin
      r_id_reg   <= m_rid;
      r_data_reg <= m_rdata;
      r_err_reg  <= m_rresp[1];
    end
  end

  // Slots count beats, so RLAST adds nothing, and both error codes count alike
  /* verilator lint_off UNUSEDSIGNAL */
  wire              unused_ok = ^{m_rlast, m_rresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  wire              r_fetch = r_valid_reg && (r_id_reg[4:1] == FETCH_BASE[4:1]);
  wire              r_slot_load = r_valid_reg && (r_id_reg[4:1] == SLOT_BASE[4:1]);

  // ==========================================================================
  // Reorder buffers
  // ==========================================================================
  wire [       4:0] pool_id;
  wire [       1:0] pool_ready;
  wire [       1:0] pool_pending;
  wire              fetch_slot;
  wire              slot_load_slot;
  wire [       1:0] pool_busy;
  wire              pool_idle;
  wire [       1:0] rob_idle;

  wire              din_beat_valid;
  wire              din_beat_ready;
  wire [AXI_DW-1:0] din_beat_data;
  wire              din_beat_err;
  wire              din_beat_last;
  wire              din_beat_job;
  wire              din_beat_end;

  wire              ks_beat_valid;
  wire              ks_beat_ready;
  wire [AXI_DW-1:0] ks_beat_data;
  wire              ks_beat_err;
  wire              ks_beat_last;
  wire              ks_beat_job;
  wire              ks_beat_end;

  wire              f_rsp_end;
  wire              sl_rsp_end;
  wire              f_rsp_last_slot;
  wire              sl_rsp_last_slot;

  assign rob_alloc_ready[INGEST] = pool_ready[0];
  assign rob_alloc_ready[KEYS]   = pool_ready[1];
  assign rob_alloc_id[INGEST]    = pool_id;
  assign rob_alloc_id[KEYS]      = pool_id;
  assign rob_alloc_id[FETCH]     = FETCH_BASE + {4'd0, fetch_slot};
  assign rob_alloc_id[SLOT_LOAD] = SLOT_BASE + {4'd0, slot_load_slot};

  // A client counts as pending while its splitter holds a live burst. The
  // pool reads it from a register and its grant from the registers below.
  reg [1:0] pool_pending_reg;
  reg [4:0] pool_alloc_id_reg;
  reg [3:0] pool_alloc_len_reg;
  reg       pool_alloc_job_reg;
  reg       pool_alloc_user_reg;

  assign pool_pending[0] = split_valid[INGEST] && !stop_mask[din_job];
  assign pool_pending[1] = split_valid[KEYS] && !stop_mask[ks_job];

  always @(posedge clk) begin
    if (rst) begin
      pool_pending_reg <= 2'b00;
      pool_alloc_reg   <= 2'b00;
    end else begin
      pool_pending_reg <= pool_pending;
      pool_alloc_reg   <= grant[KEYS:INGEST];
    end
  end

  always @(posedge clk) begin
    if (grant[KEYS:INGEST] != 2'b00) begin
      pool_alloc_id_reg   <= pool_id;
      pool_alloc_len_reg  <= grant_len;
      pool_alloc_job_reg  <= grant[INGEST] ? din_job : ks_job;
      pool_alloc_user_reg <= grant[INGEST] ? split_last[INGEST] : split_last[KEYS];
    end
  end

  bxm_dma_pool #(
      .DW   (AXI_DW),
      .IDS  (POOL_IDS),
      .SHARE(POOL_SHARE),
      .FLOOR(POOL_FLOOR)
  ) u_pool (
      .clk             (clk),
      .rst             (rst),
      .discard_job     (kill_pending_reg),
      .pending         (pool_pending_reg),
      .alloc_ready     (pool_ready),
      .alloc_id        (pool_id),
      .alloc_valid     (pool_alloc_reg),
      .alloc_granted_id(pool_alloc_id_reg),
      .alloc_len       (pool_alloc_len_reg),
      .alloc_job       (pool_alloc_job_reg),
      .alloc_user      (pool_alloc_user_reg),
      .wr_valid        (r_pool_reg),
      .wr_id           (r_id_reg),
      .wr_data         (r_data_reg),
      .wr_err          (r_err_reg),
      .ing_valid       (din_beat_valid),
      .ing_ready       (din_beat_ready),
      .ing_data        (din_beat_data),
      .ing_err         (din_beat_err),
      .ing_last        (din_beat_last),
      .ing_job         (din_beat_job),
      .ing_user        (din_beat_end),
      .key_valid       (ks_beat_valid),
      .key_ready       (ks_beat_ready),
      .key_data        (ks_beat_data),
      .key_err         (ks_beat_err),
      .key_last        (ks_beat_last),
      .key_job         (ks_beat_job),
      .key_user        (ks_beat_end),
      .job_busy        (pool_busy),
      .idle            (pool_idle)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_dma_rob #(
      .DW    (AXI_DW),
      .SLOTS (FETCH_IDS),
      .USER_W(1)
  ) u_rob_fetch (
      .clk        (clk),
      .rst        (rst),
      .discard_job(2'b00),
      .alloc_ready(rob_alloc_ready[FETCH]),
      .alloc_valid(grant[FETCH]),
      .alloc_len  (split_len[FETCH]),
      .alloc_job  (1'b0),
      .alloc_user (split_last[FETCH]),
      .alloc_slot (fetch_slot),
      .wr_valid   (r_fetch),
      .wr_slot    (r_id_reg[0]),
      .wr_data    (r_data_reg),
      .wr_err     (r_err_reg),
      .out_valid  (f_rsp_valid),
      .out_ready  (1'b1),
      .out_data   (f_rsp_data),
      .out_err    (f_rsp_err),
      .out_last   (f_rsp_last_slot),
      .out_job    (),
      .out_user   (f_rsp_end),
      .job_busy   (),
      .idle       (rob_idle[0])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_dma_rob #(
      .DW    (AXI_DW),
      .SLOTS (SLOT_IDS),
      .USER_W(1)
  ) u_rob_slot_load (
      .clk        (clk),
      .rst        (rst),
      .discard_job(2'b00),
      .alloc_ready(rob_alloc_ready[SLOT_LOAD]),
      .alloc_valid(grant[SLOT_LOAD]),
      .alloc_len  (split_len[SLOT_LOAD]),
      .alloc_job  (1'b0),
      .alloc_user (split_last[SLOT_LOAD]),
      .alloc_slot (slot_load_slot),
      .wr_valid   (r_slot_load),
      .wr_slot    (r_id_reg[0]),
      .wr_data    (r_data_reg),
      .wr_err     (r_err_reg),
      .out_valid  (sl_rsp_valid),
      .out_ready  (1'b1),
      .out_data   (sl_rsp_data),
      .out_err    (sl_rsp_err),
      .out_last   (sl_rsp_last_slot),
      .out_job    (),
      .out_user   (sl_rsp_end),
      .job_busy   (),
      .idle       (rob_idle[1])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign f_rsp_last  = f_rsp_last_slot && f_rsp_end;
  assign sl_rsp_last = sl_rsp_last_slot && sl_rsp_end;

  // ==========================================================================
  // Ingest bus and key-stream hand-off
  // ==========================================================================
  wire        ingest_crc_push;
  wire        ingest_crc_job;
  wire [ 1:0] ingest_crc_body;
  wire [31:0] ingest_crc_value;
  wire [31:0] ingest_crc_after;
  wire [ 2:0] ingest_crc_count;
  wire        ingest_err_valid;
  wire        ingest_err_job;
  wire [ 1:0] ingest_busy;
  wire        ingest_din_done;
  wire        ingest_din_done_job;

  bxm_dma_ingest #(
      .LANES (LANES),
      .AXI_DW(AXI_DW)
  ) u_ingest (
      .clk             (clk),
      .rst             (rst),
      .kill_pending    (kill_pending_reg),
      .srst_req        (srst_req),
      .din_uop_push    (din_push_reg),
      .din_uop_in      (din_push_uop_reg),
      .din_uop_ready   (din_uop_ready),
      .din_done        (ingest_din_done),
      .din_done_job    (ingest_din_done_job),
      .ks_request_push (ks_push_reg),
      .ks_request_job  (ks_push_job_reg),
      .ks_request_after(ks_push_after_reg),
      .ks_request_first(ks_push_first_reg),
      .ks_request_mi   (ks_push_mi_reg),
      .ks_request_ready(ks_request_ready),
      .din_beat_valid  (din_beat_valid),
      .din_beat_ready  (din_beat_ready),
      .din_beat_data   (din_beat_data),
      .din_beat_err    (din_beat_err),
      .din_beat_last   (din_beat_last),
      .din_beat_job    (din_beat_job),
      .din_beat_end    (din_beat_end),
      .ks_beat_valid   (ks_beat_valid),
      .ks_beat_ready   (ks_beat_ready),
      .ks_beat_data    (ks_beat_data),
      .ks_beat_err     (ks_beat_err),
      .ks_beat_last    (ks_beat_last),
      .ks_beat_job     (ks_beat_job),
      .ks_beat_end     (ks_beat_end),
      .ks_valid        (ks_valid),
      .ks_ready        (ks_ready),
      .ks_data         (ks_data),
      .ks_last         (ks_last),
      .ing_valid       (ing_valid),
      .ing_data        (ing_data),
      .ing_hdr         (ing_hdr),
      .ing_job         (ing_job),
      .ing_body        (ing_body),
      .ing_mi          (ing_mi),
      .ing_first       (ing_first),
      .ing_last        (ing_last),
      .spw_req_valid   (spw_req_valid),
      .spw_req_ready   (spw_req_ready),
      .spw_req_write   (spw_req_write),
      .spw_req_mode    (spw_req_mode),
      .spw_req_job     (spw_req_job),
      .spw_req_lp      (spw_req_lp),
      .spw_req_row     (spw_req_row),
      .spw_req_logn    (spw_req_logn),
      .spw_req_wdata   (spw_req_wdata),
      .crc_push        (ingest_crc_push),
      .crc_count       (ingest_crc_count),
      .crc_push_job    (ingest_crc_job),
      .crc_push_body   (ingest_crc_body),
      .crc_push_value  (ingest_crc_value),
      .crc_push_after  (ingest_crc_after),
      .err_valid       (ingest_err_valid),
      .err_job         (ingest_err_job),
      .job_busy        (ingest_busy)
  );

  // A done that left the block in the cycle of its job's kill is dropped here
  assign din_done = ingest_din_done && !stop_mask[ingest_din_done_job];

  // ==========================================================================
  // Write queue
  // ==========================================================================
  wire        write_crc_push;
  wire        write_crc_job;
  wire [31:0] write_crc_value;
  wire [31:0] write_crc_after;
  wire [ 2:0] write_crc_count;
  wire        write_err_valid;
  wire        write_err_job;
  wire [ 1:0] write_busy;
  wire        write_idle;
  wire        write_dout_ready;
  wire        write_dout_done;
  wire        write_awvalid;
  wire        write_wvalid;
  wire        write_bready;
  wire        write_dctl_ready;
  wire        write_dctl_done;
  wire        write_dctl_err;
  wire        write_done_job;
  wire        write_done_free;
  reg  [ 1:0] crc_busy_reg;

  bxm_dma_wr #(
      .LANES (LANES),
      .AXI_DW(AXI_DW)
  ) u_wr (
      .clk           (clk),
      .rst           (rst),
      .kill_valid    (kill_valid),
      .kill_job      (kill_job),
      .srst_req      (srst_req),
      .kill_pending  (kill_pending_reg),
      .dout_valid    (dout_valid),
      .dout_ready    (write_dout_ready),
      .dout_uop      (dout_uop),
      .dout_data     (dout_data),
      .dout_done     (write_dout_done),
      .dctl_valid    (dctl_valid),
      .dctl_ready    (write_dctl_ready),
      .dctl_uop      (dctl_uop),
      .dctl_data     (dctl_data),
      .dctl_done     (write_dctl_done),
      .dctl_err      (write_dctl_err),
      .done_job      (write_done_job),
      .done_free     (write_done_free),
      .spr_req_valid (spr_req_valid),
      .spr_req_ready (spr_req_ready),
      .spr_req_write (spr_req_write),
      .spr_req_mode  (spr_req_mode),
      .spr_req_job   (spr_req_job),
      .spr_req_lp    (spr_req_lp),
      .spr_req_row   (spr_req_row),
      .spr_req_logn  (spr_req_logn),
      .spr_req_wdata (spr_req_wdata),
      .spr_rd_valid  (spr_rd_valid),
      .spr_rd_data   (spr_rd_data),
      .m_awvalid     (write_awvalid),
      .m_awready     (m_awready),
      .m_awid        (m_awid),
      .m_awaddr      (m_awaddr),
      .m_awlen       (m_awlen),
      .m_awsize      (m_awsize),
      .m_awburst     (m_awburst),
      .m_wvalid      (write_wvalid),
      .m_wready      (m_wready),
      .m_wdata       (m_wdata),
      .m_wstrb       (m_wstrb),
      .m_wlast       (m_wlast),
      .m_bvalid      (m_bvalid),
      .m_bready      (write_bready),
      .m_bid         (m_bid),
      .m_bresp       (m_bresp),
      .crc_push      (write_crc_push),
      .crc_count     (write_crc_count),
      .crc_busy      (crc_busy_reg),
      .crc_push_job  (write_crc_job),
      .crc_push_value(write_crc_value),
      .crc_push_after(write_crc_after),
      .err_valid     (write_err_valid),
      .err_job       (write_err_job),
      .job_busy      (write_busy),
      .idle          (write_idle)
  );

  // Readies are held low in every reset cycle and dones are dropped from the
  // cycle of a kill on, next to the ports, so the block pins stay registered
  assign dout_ready = write_dout_ready && !rst;
  assign dctl_ready = write_dctl_ready && !rst;
  assign dout_done  = write_dout_done && !stop_mask[write_done_job];
  assign m_awvalid  = write_awvalid && !rst;
  assign m_wvalid   = write_wvalid && !rst;
  assign m_bready   = write_bready && !rst;
  assign dctl_done  = write_dctl_done && (write_done_free || !stop_mask[write_done_job]);
  assign dctl_err   = write_dctl_err && (write_done_free || !stop_mask[write_done_job]);

  // ==========================================================================
  // Transfer CRC, scaled by the bytes that follow
  // ==========================================================================
  localparam integer CRC_ITEM_W = 67;

  wire                  ingest_item_valid;
  wire                  ingest_item_pop;
  wire [CRC_ITEM_W-1:0] ingest_item;
  wire                  write_item_valid;
  wire                  write_item_pop;
  wire [CRC_ITEM_W-1:0] write_item;
  reg                   crc_turn_reg;

  // Producers hold back on the count, so in_ready is left open
  /* verilator lint_off PINCONNECTEMPTY */
  bxm_fifo #(
      .WIDTH(CRC_ITEM_W),
      .DEPTH(CRC_DEPTH)
  ) u_crc_ingest (
      .clk      (clk),
      .rst      (rst),
      .in_valid (ingest_crc_push),
      .in_ready (),
      .in_data  ({ingest_crc_job, ingest_crc_body, ingest_crc_after, ingest_crc_value}),
      .out_valid(ingest_item_valid),
      .out_ready(ingest_item_pop),
      .out_data (ingest_item),
      .count    (ingest_crc_count)
  );

  bxm_fifo #(
      .WIDTH(CRC_ITEM_W),
      .DEPTH(CRC_DEPTH)
  ) u_crc_write (
      .clk      (clk),
      .rst      (rst),
      .in_valid (write_crc_push),
      .in_ready (),
      .in_data  ({write_crc_job, `BXM_BODY_RES, write_crc_after, write_crc_value}),
      .out_valid(write_item_valid),
      .out_ready(write_item_pop),
      .out_data (write_item),
      .count    (write_crc_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ingest_item_pop = ingest_item_valid && (!write_item_valid || !crc_turn_reg);
  assign write_item_pop  = write_item_valid && !ingest_item_pop;

  wire [CRC_ITEM_W-1:0] shift_item = ingest_item_pop ? ingest_item : write_item;
  wire                  shift_out_valid;
  wire [          31:0] shift_out_crc;
  wire [           2:0] shift_out_tag;

  always @(posedge clk) begin
    if (rst) begin
      crc_turn_reg <= 1'b0;
    end else if (ingest_item_pop) begin
      crc_turn_reg <= 1'b1;
    end else if (write_item_pop) begin
      crc_turn_reg <= 1'b0;
    end
  end

  bxm_crc32c_shift #(
      .TAG_W  (3),
      .COUNT_W(CRC_COUNT_W)
  ) u_crc_shift (
      .clk      (clk),
      .rst      (rst),
      .in_valid (ingest_item_pop || write_item_pop),
      .in_crc   (shift_item[31:0]),
      .in_bytes (shift_item[63:32]),
      .in_tag   (shift_item[66:64]),
      .out_valid(shift_out_valid),
      .out_crc  (shift_out_crc),
      .out_tag  (shift_out_tag)
  );

  // Reports of a job under kill are dropped, since its index can be handed to a
  // new job as soon as kill_ack is seen
  assign crc_valid = shift_out_valid && !kill_pending_reg[shift_out_tag[2]];
  assign crc_job   = shift_out_tag[2];
  assign crc_body  = shift_out_tag[1:0];
  assign crc_value = shift_out_crc;

  // CRC items per job, from push to report
  reg [5:0] crc_jobs_reg[0:1];
  reg [5:0] crc_jobs_next[0:1];
  integer job;
  always @(*) begin
    for (job = 0; job < 2; job = job + 1) begin
      crc_jobs_next[job] = crc_jobs_reg[job] + {5'd0, ingest_crc_push && (ingest_crc_job == job[0])}
          + {5'd0, write_crc_push && (write_crc_job == job[0])} - {5'd0, shift_out_valid && (shift_out_tag[2] == job[0])};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      crc_jobs_reg[0] <= 6'd0;
      crc_jobs_reg[1] <= 6'd0;
      crc_busy_reg    <= 2'b00;
    end else begin
      crc_jobs_reg[0] <= crc_jobs_next[0];
      crc_jobs_reg[1] <= crc_jobs_next[1];
      crc_busy_reg    <= {crc_jobs_next[1] != 6'd0, crc_jobs_next[0] != 6'd0};
    end
  end

  // ==========================================================================
  // Bus errors, one report per cycle
  // ==========================================================================
  reg [1:0] err_pending_reg;
  wire [1:0] err_new = {ingest_err_valid && ingest_err_job, ingest_err_valid && !ingest_err_job}
      | {write_err_valid && write_err_job, write_err_valid && !write_err_job};
  wire [1:0] err_all = (err_pending_reg | err_new) & ~kill_pending_reg;
  wire [1:0] err_out = err_all[0] ? 2'b01 : err_all;

  always @(posedge clk) begin
    if (rst) begin
      err_pending_reg <= 2'b00;
      dma_err_valid   <= 1'b0;
      dma_err_job     <= 1'b0;
    end else begin
      err_pending_reg <= err_all & ~err_out;
      dma_err_valid   <= (err_out != 2'b00);
      dma_err_job     <= err_out[1];
    end
  end

  // ==========================================================================
  // Job occupancy and idle
  // ==========================================================================
  // The block status pins are a cycle late, so work held in the registers
  // toward the blocks counts here
  wire [1:0] push_busy = {din_push_reg && din_push_uop_reg[`BXM_DIN_JOB], din_push_reg && !din_push_uop_reg[`BXM_DIN_JOB]}
      | {ks_push_reg && ks_push_job_reg, ks_push_reg && !ks_push_job_reg}
      | {pool_hold && pool_alloc_job_reg, pool_hold && !pool_alloc_job_reg};

  assign job_busy[0] = pool_busy[0] || ingest_busy[0] || write_busy[0] || (crc_jobs_reg[0] != 6'd0) || push_busy[0]
      || (!split_req_ready[INGEST] && !din_job) || (!split_req_ready[KEYS] && !ks_job);
  assign job_busy[1] = pool_busy[1] || ingest_busy[1] || write_busy[1] || (crc_jobs_reg[1] != 6'd0) || push_busy[1]
      || (!split_req_ready[INGEST] && din_job) || (!split_req_ready[KEYS] && ks_job);

  assign dma_idle = pool_idle && (rob_idle == 2'b11) && write_idle && !m_arvalid;

endmodule
