// ============================================================================
// tb_dma.sv : bxm_dma unit bench
// ============================================================================
`include "bxm_defs.vh"

module tb_dma #(
    parameter int LANES     = 64,
    parameter int AXI_DW    = 512,
    parameter int LOGN_MAX  = 14,
    parameter int LMAX      = 8,
    parameter int MAC_LANES = 64
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int WORDS = AXI_DW / 64;
  localparam int ROW_BYTES = LANES * 8;
  localparam int SPAD_LAT = `BXM_SPAD_RD_LAT;
  localparam longint MAX_CYCLES = 3_000_000;
  localparam logic [31:0] POLY = 32'h82F63B78;

  // --------------------------------------------------------------------------
  // Clock, reset, watchdog
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1250ps clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // --------------------------------------------------------------------------
  // DUT signals
  // --------------------------------------------------------------------------
  logic                   f_req_valid;
  logic                   f_req_ready;
  logic [           39:0] f_req_addr;
  logic [           23:0] f_req_bytes;
  logic                   f_rsp_valid;
  logic [     AXI_DW-1:0] f_rsp_data;
  logic                   f_rsp_last;
  logic                   f_rsp_err;
  logic                   sl_req_valid;
  logic                   sl_req_ready;
  logic [           39:0] sl_req_addr;
  logic [           23:0] sl_req_bytes;
  logic                   sl_rsp_valid;
  logic [     AXI_DW-1:0] sl_rsp_data;
  logic                   sl_rsp_last;
  logic                   sl_rsp_err;
  logic                   din_valid;
  logic                   din_ready;
  logic [ `BXM_DIN_W-1:0] din_uop;
  logic                   din_done;
  logic                   ing_valid;
  logic [     AXI_DW-1:0] ing_data;
  logic                   ing_hdr;
  logic                   ing_job;
  logic [            1:0] ing_body;
  logic [            4:0] ing_mi;
  logic                   ing_first;
  logic                   ing_last;
  logic                   ks_req_valid;
  logic                   ks_req_ready;
  logic                   ks_req_job;
  logic [           39:0] ks_req_addr;
  logic [           23:0] ks_req_bytes;
  logic [           31:0] ks_req_after;
  logic                   ks_req_first;
  logic [  `BXM_MI_W-1:0] ks_req_mi;
  logic                   ks_valid;
  logic                   ks_ready;
  logic [     AXI_DW-1:0] ks_data;
  logic                   ks_last;
  logic                   dout_valid;
  logic                   dout_ready;
  logic [`BXM_DOUT_W-1:0] dout_uop;
  logic [          511:0] dout_data;
  logic                   dout_done;
  logic                   dctl_valid;
  logic                   dctl_ready;
  logic [`BXM_DOUT_W-1:0] dctl_uop;
  logic [          511:0] dctl_data;
  logic                   dctl_done;
  logic                   spw_req_valid;
  logic                   spw_req_ready;
  logic                   spw_req_write;
  logic                   spw_req_mode;
  logic                   spw_req_job;
  logic [  `BXM_LP_W-1:0] spw_req_lp;
  logic [            9:0] spw_req_row;
  logic [            1:0] spw_req_logn;
  logic [   LANES*36-1:0] spw_req_wdata;
  logic                   spr_req_valid;
  logic                   spr_req_ready;
  logic                   spr_req_write;
  logic                   spr_req_mode;
  logic                   spr_req_job;
  logic [  `BXM_LP_W-1:0] spr_req_lp;
  logic [            9:0] spr_req_row;
  logic [            1:0] spr_req_logn;
  logic [   LANES*36-1:0] spr_req_wdata;
  logic                   spr_rd_valid;
  logic [   LANES*36-1:0] spr_rd_data;
  logic                   crc_valid;
  logic                   crc_job;
  logic [            1:0] crc_body;
  logic [           31:0] crc_value;
  logic                   dma_err_valid;
  logic                   dma_err_job;
  logic                   kill_valid;
  logic                   kill_job;
  logic                   kill_ack;
  logic                   srst_req;
  logic                   dma_idle;

  logic                   awvalid;
  logic                   awready;
  logic [            4:0] awid;
  logic [           39:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   wvalid;
  logic                   wready;
  logic [     AXI_DW-1:0] wdata;
  logic [   AXI_DW/8-1:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [            4:0] bid;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [            4:0] arid;
  logic [           39:0] araddr;
  logic [            7:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic                   rvalid;
  logic                   rready;
  logic [            4:0] rid;
  logic [     AXI_DW-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;

  bxm_dma #(
      .LANES (LANES),
      .AXI_DW(AXI_DW)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .f_req_valid  (f_req_valid),
      .f_req_ready  (f_req_ready),
      .f_req_addr   (f_req_addr),
      .f_req_bytes  (f_req_bytes),
      .f_rsp_valid  (f_rsp_valid),
      .f_rsp_data   (f_rsp_data),
      .f_rsp_last   (f_rsp_last),
      .f_rsp_err    (f_rsp_err),
      .sl_req_valid (sl_req_valid),
      .sl_req_ready (sl_req_ready),
      .sl_req_addr  (sl_req_addr),
      .sl_req_bytes (sl_req_bytes),
      .sl_rsp_valid (sl_rsp_valid),
      .sl_rsp_data  (sl_rsp_data),
      .sl_rsp_last  (sl_rsp_last),
      .sl_rsp_err   (sl_rsp_err),
      .din_valid    (din_valid),
      .din_ready    (din_ready),
      .din_uop      (din_uop),
      .din_done     (din_done),
      .ing_valid    (ing_valid),
      .ing_data     (ing_data),
      .ing_hdr      (ing_hdr),
      .ing_job      (ing_job),
      .ing_body     (ing_body),
      .ing_mi       (ing_mi),
      .ing_first    (ing_first),
      .ing_last     (ing_last),
      .ks_req_valid (ks_req_valid),
      .ks_req_ready (ks_req_ready),
      .ks_req_job   (ks_req_job),
      .ks_req_addr  (ks_req_addr),
      .ks_req_bytes (ks_req_bytes),
      .ks_req_after (ks_req_after),
      .ks_req_first (ks_req_first),
      .ks_req_mi    (ks_req_mi),
      .ks_valid     (ks_valid),
      .ks_ready     (ks_ready),
      .ks_data      (ks_data),
      .ks_last      (ks_last),
      .dout_valid   (dout_valid),
      .dout_ready   (dout_ready),
      .dout_uop     (dout_uop),
      .dout_data    (dout_data),
      .dout_done    (dout_done),
      .dctl_valid   (dctl_valid),
      .dctl_ready   (dctl_ready),
      .dctl_uop     (dctl_uop),
      .dctl_data    (dctl_data),
      .dctl_done    (dctl_done),
      .spw_req_valid(spw_req_valid),
      .spw_req_ready(spw_req_ready),
      .spw_req_write(spw_req_write),
      .spw_req_mode (spw_req_mode),
      .spw_req_job  (spw_req_job),
      .spw_req_lp   (spw_req_lp),
      .spw_req_row  (spw_req_row),
      .spw_req_logn (spw_req_logn),
      .spw_req_wdata(spw_req_wdata),
      .spr_req_valid(spr_req_valid),
      .spr_req_ready(spr_req_ready),
      .spr_req_write(spr_req_write),
      .spr_req_mode (spr_req_mode),
      .spr_req_job  (spr_req_job),
      .spr_req_lp   (spr_req_lp),
      .spr_req_row  (spr_req_row),
      .spr_req_logn (spr_req_logn),
      .spr_req_wdata(spr_req_wdata),
      .spr_rd_valid (spr_rd_valid),
      .spr_rd_data  (spr_rd_data),
      .crc_valid    (crc_valid),
      .crc_job      (crc_job),
      .crc_body     (crc_body),
      .crc_value    (crc_value),
      .dma_err_valid(dma_err_valid),
      .dma_err_job  (dma_err_job),
      .kill_valid   (kill_valid),
      .kill_job     (kill_job),
      .kill_ack     (kill_ack),
      .srst_req     (srst_req),
      .dma_idle     (dma_idle),
      .m_awvalid    (awvalid),
      .m_awready    (awready),
      .m_awid       (awid),
      .m_awaddr     (awaddr),
      .m_awlen      (awlen),
      .m_awsize     (awsize),
      .m_awburst    (awburst),
      .m_wvalid     (wvalid),
      .m_wready     (wready),
      .m_wdata      (wdata),
      .m_wstrb      (wstrb),
      .m_wlast      (wlast),
      .m_bvalid     (bvalid),
      .m_bready     (bready),
      .m_bid        (bid),
      .m_bresp      (bresp),
      .m_arvalid    (arvalid),
      .m_arready    (arready),
      .m_arid       (arid),
      .m_araddr     (araddr),
      .m_arlen      (arlen),
      .m_arsize     (arsize),
      .m_arburst    (arburst),
      .m_rvalid     (rvalid),
      .m_rready     (rready),
      .m_rid        (rid),
      .m_rdata      (rdata),
      .m_rresp      (rresp),
      .m_rlast      (rlast)
  );

  bxm_axi_mem #(
      .DW(AXI_DW),
      .IW(5),
      .AW(40)
  ) u_mem (
      .clk      (clk),
      .rst      (rst),
      .s_awvalid(awvalid),
      .s_awready(awready),
      .s_awid   (awid),
      .s_awaddr (awaddr),
      .s_awlen  (awlen),
      .s_awsize (awsize),
      .s_awburst(awburst),
      .s_wvalid (wvalid),
      .s_wready (wready),
      .s_wdata  (wdata),
      .s_wstrb  (wstrb),
      .s_wlast  (wlast),
      .s_bvalid (bvalid),
      .s_bready (bready),
      .s_bid    (bid),
      .s_bresp  (bresp),
      .s_arvalid(arvalid),
      .s_arready(arready),
      .s_arid   (arid),
      .s_araddr (araddr),
      .s_arlen  (arlen),
      .s_arsize (arsize),
      .s_arburst(arburst),
      .s_rvalid (rvalid),
      .s_rready (rready),
      .s_rid    (rid),
      .s_rdata  (rdata),
      .s_rresp  (rresp),
      .s_rlast  (rlast)
  );

  bxm_axi4_checker #(
      .DW(AXI_DW),
      .IW(5),
      .AW(40)
  ) u_axi_check (
      .clk    (clk),
      .rst    (rst),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // ==========================================================================
  // Reference CRC-32C, bit by bit
  // ==========================================================================
  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value = crc ^ {24'd0, data};
    for (int k = 0; k < 8; k++) value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
    return value;
  endfunction

  function automatic logic [31:0] crc_words(input logic [63:0] words[$]);
    logic [31:0] value = 32'hFFFF_FFFF;
    foreach (words[i]) for (int b = 0; b < 8; b++) value = crc_byte(value, words[i][8*b+:8]);
    return ~value;
  endfunction

  function automatic logic [31:0] crc_memory(input longint unsigned addr,
                                             input longint unsigned bytes);
    logic [63:0] words[$];
    for (longint unsigned offset = 0; offset < bytes; offset += 8)
    words.push_back(u_mem.peek(addr + offset));
    return crc_words(words);
  endfunction

  // ==========================================================================
  // Test data
  // ==========================================================================
  function automatic logic [35:0] spad_value(input int lp, input int row, input int lane);
    logic [63:0] mix = {32'(lp), 32'(row * LANES + lane)} * 64'h9E37_79B9_7F4A_7C15;
    return mix[63:28];
  endfunction

  task automatic fill_memory(input longint unsigned addr, input longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 8)
      u_mem.poke(addr + offset, {$urandom, $urandom});
  endtask

  function automatic logic [AXI_DW-1:0] memory_beat(input longint unsigned addr);
    logic [AXI_DW-1:0] beat;
    for (int k = 0; k < WORDS; k++) beat[64*k+:64] = u_mem.peek(addr + 8 * k);
    return beat;
  endfunction

  // ==========================================================================
  // Scratchpad responders
  // ==========================================================================
  int spw_ready_pct = 60;
  int spr_ready_pct = 60;
  logic [LANES*36-1:0] spad_rows[longint];
  int spad_row_job[longint];

  always @(posedge clk) begin
    if (rst) begin
      spw_req_ready <= 1'b0;
      spr_req_ready <= 1'b0;
    end else begin
      spw_req_ready <= ($urandom % 100) < spw_ready_pct;
      spr_req_ready <= ($urandom % 100) < spr_ready_pct;
      if (spw_req_valid && spw_req_ready) begin
        if (!spw_req_write || spw_req_mode != `BXM_SPAD_ROW)
          $fatal(1, "ingest port request is not a row write");
        spad_rows[{spw_req_lp, spw_req_row}]    = spw_req_wdata;
        spad_row_job[{spw_req_lp, spw_req_row}] = spw_req_job;
      end
    end
  end

  logic [SPAD_LAT-1:0] rd_pipe_valid;
  logic [LANES*36-1:0] rd_pipe_data  [SPAD_LAT];
  always @(posedge clk) begin
    logic [LANES*36-1:0] row;
    if (rst) begin
      rd_pipe_valid <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++)
      row[36*lane+:36] = spad_value(spr_req_lp, spr_req_row, lane);
      rd_pipe_valid[0] <= spr_req_valid && spr_req_ready;
      rd_pipe_data[0]  <= row;
      for (int k = 1; k < SPAD_LAT; k++) begin
        rd_pipe_valid[k] <= rd_pipe_valid[k-1];
        rd_pipe_data[k]  <= rd_pipe_data[k-1];
      end
      if (spr_req_valid && spr_req_ready && (spr_req_write || spr_req_mode != `BXM_SPAD_ROW))
        $fatal(1, "write-back port request is not a row read");
    end
  end
  assign spr_rd_valid = rd_pipe_valid[SPAD_LAT-1];
  assign spr_rd_data  = rd_pipe_data[SPAD_LAT-1];

  // ==========================================================================
  // Ingest driver and checks
  // ==========================================================================
  typedef struct {
    logic [AXI_DW-1:0] data;
    bit                hdr;
    bit                job;
    logic [1:0]        body;
    logic [4:0]        mi;
    bit                first;
    bit                last;
    bit                any_data;
    int                uop;
  } beat_t;

  typedef struct {
    logic [`BXM_DIN_W-1:0] uop;
    int                    id;
  } din_item_t;

  din_item_t din_q              [$];
  beat_t     exp_ing            [$];
  beat_t     exp_key            [$];
  beat_t     exp_ks             [$];
  int        din_beats_left     [int];
  int        din_order          [$];
  int        din_next_id = 0;
  int        din_done_count = 0;
  int        din_gap_pct = 30;
  bit        killed             [2] = '{1'b0, 1'b0};
  longint    kill_cycle         [2] = '{0, 0};
  int        ing_beats = 0;
  int        ks_beats = 0;

  always @(posedge clk) begin
    if (rst || (din_valid && killed[din_uop[`BXM_DIN_JOB]])) begin
      din_valid <= 1'b0;
    end else if (!din_valid || din_ready) begin
      if (din_q.size() != 0 && ($urandom % 100) >= din_gap_pct) begin
        din_item_t item;
        item = din_q.pop_front();
        din_uop   <= item.uop;
        din_valid <= 1'b1;
      end else begin
        din_valid <= 1'b0;
      end
    end
  end

  // Queue one DMA-in micro-op and its expected beats
  task automatic push_din(input bit job, input logic [1:0] kind, input logic [1:0] body,
                          input int lp, input int logn, input longint unsigned addr,
                          input int bytes, input longint after, input bit first,
                          input bit any_data);
    din_item_t item;
    beat_t beat;
    int beats = bytes / BEAT_BYTES;
    item.uop = '0;
    item.uop[`BXM_DIN_JOB]   = job;
    item.uop[`BXM_DIN_KIND]  = kind;
    item.uop[`BXM_DIN_BODY]  = body;
    item.uop[`BXM_DIN_MI]    = 5'(lp % 8);
    item.uop[`BXM_DIN_LP]    = 9'(lp);
    item.uop[`BXM_DIN_LOGN]  = 2'(logn - 12);
    item.uop[`BXM_DIN_ADDR]  = 40'(addr);
    item.uop[`BXM_DIN_BYTES] = 24'(bytes);
    item.uop[`BXM_DIN_AFTER] = 32'(after);
    item.uop[`BXM_DIN_FIRST] = first;
    item.id = din_next_id++;
    for (int k = 0; k < beats; k++) begin
      beat.data     = memory_beat(addr + longint'(k) * BEAT_BYTES);
      beat.hdr      = (kind == `BXM_DIN_HEADER);
      beat.job      = job;
      beat.body     = body;
      beat.mi       = 5'(lp % 8);
      beat.first    = (k == 0);
      beat.last     = (k == beats - 1);
      beat.any_data = any_data;
      beat.uop      = item.id;
      exp_ing.push_back(beat);
    end
    din_beats_left[item.id] = beats;
    din_order.push_back(item.id);
    din_q.push_back(item);
  endtask

  function automatic bit grace(input bit job);
    return killed[job] && (cycle <= kill_cycle[job] + 3);
  endfunction

  function automatic void purge_job(input bit job);
    beat_t kept[$];
    int order[$];
    foreach (exp_ing[i]) if (exp_ing[i].job != job) kept.push_back(exp_ing[i]);
    exp_ing = kept;
    kept.delete();
    foreach (exp_key[i]) if (exp_key[i].job != job) kept.push_back(exp_key[i]);
    exp_key = kept;
    kept.delete();
    foreach (exp_ks[i]) if (exp_ks[i].job != job) kept.push_back(exp_ks[i]);
    exp_ks = kept;
  endfunction

  function automatic void check_beat(input string name, ref beat_t exp[$], input bit is_key);
    beat_t expected;
    if (exp.size() == 0) $fatal(1, "%s: unexpected beat at cycle %0d", name, cycle);
    expected = exp.pop_front();
    if ((expected.any_data == 1'b0 && ing_data !== expected.data) || ing_job !== expected.job
        || ing_first !== expected.first || ing_last !== expected.last || ing_body !== expected.body
        || ing_mi !== expected.mi || (!is_key && ing_hdr !== expected.hdr) || (is_key && ing_hdr !== 1'b0))
      $fatal(
          1,
          "%s: beat mismatch at cycle %0d (job %0d body %0d first %0d last %0d)",
          name,
          cycle,
          ing_job,
          ing_body,
          ing_first,
          ing_last
      );
    if (!is_key) din_beats_left[expected.uop]--;
  endfunction

  always @(posedge clk) begin
    if (!rst && ing_valid) begin
      if (killed[ing_job] && !grace(ing_job)) $fatal(1, "ingest beat of killed job %0d", ing_job);
      if (!killed[ing_job]) begin
        if (ing_body == `BXM_BODY_KEY && !ing_hdr) check_beat("ingest key", exp_key, 1'b1);
        else check_beat("ingest", exp_ing, 1'b0);
        ing_beats++;
      end
    end

    // Done order: every beat of a micro-op shown before its done
    if (!rst && din_done) begin
      int id;
      if (din_order.size() == 0) $fatal(1, "din_done with nothing queued");
      id = din_order.pop_front();
      if (din_beats_left[id] != 0)
        $fatal(1, "din_done for micro-op %0d with %0d beats missing", id, din_beats_left[id]);
      din_done_count++;
    end
  end

  // ==========================================================================
  // Key stream driver and consumer
  // ==========================================================================
  typedef struct {
    bit         job;
    longint     addr;
    int         bytes;
    longint     after;
    bit         first;
    logic [4:0] mi;
  } ks_item_t;

  ks_item_t ks_q                 [$];
  int       ks_ready_pct = 70;
  int       ks_requests_done = 0;
  int       ks_next_mi = 0;

  always @(posedge clk) begin
    if (rst) begin
      ks_req_valid <= 1'b0;
      ks_ready     <= 1'b0;
    end else begin
      ks_ready <= ($urandom % 100) < ks_ready_pct;
      if (ks_req_valid && killed[ks_req_job]) begin
        ks_req_valid <= 1'b0;
      end else if (!ks_req_valid || ks_req_ready) begin
        if (ks_q.size() != 0) begin
          ks_item_t item;
          item = ks_q.pop_front();
          ks_req_valid <= 1'b1;
          ks_req_job   <= item.job;
          ks_req_addr  <= 40'(item.addr);
          ks_req_bytes <= 24'(item.bytes);
          ks_req_after <= 32'(item.after);
          ks_req_first <= item.first;
          ks_req_mi    <= item.mi;
        end else begin
          ks_req_valid <= 1'b0;
        end
      end
    end
  end

  task automatic push_ks(input bit job, input longint unsigned addr, input int bytes,
                         input longint after, input bit first, input bit any_data);
    ks_item_t item;
    beat_t beat;
    int beats = bytes / BEAT_BYTES;
    item.job   = job;
    item.addr  = addr;
    item.bytes = bytes;
    item.after = after;
    item.first = first;
    // Target limbs cycle through q_0 to q_7 and P
    item.mi    = (ks_next_mi == 8) ? `BXM_MI_P : 5'(ks_next_mi);
    ks_next_mi = (ks_next_mi + 1) % 9;
    for (int k = 0; k < beats; k++) begin
      beat.data     = memory_beat(addr + longint'(k) * BEAT_BYTES);
      beat.hdr      = 1'b0;
      beat.job      = job;
      beat.body     = `BXM_BODY_KEY;
      beat.mi       = item.mi;
      beat.first    = (k == 0);
      beat.last     = (k == beats - 1);
      beat.any_data = any_data;
      beat.uop      = -1;
      exp_key.push_back(beat);
      exp_ks.push_back(beat);
    end
    ks_q.push_back(item);
  endtask

  always @(posedge clk) begin
    // The key stream carries no job, so a beat of a job killed in this very
    // cycle is recognised only by not matching the queue
    if (!rst && ks_valid && ks_ready) begin
      beat_t expected;
      bit    beat_ok;
      beat_ok = exp_ks.size() != 0;
      if (beat_ok) begin
        expected = exp_ks[0];
        beat_ok  = (expected.any_data || ks_data === expected.data) && ks_last === expected.last;
      end
      if (beat_ok) begin
        void'(exp_ks.pop_front());
        if (ks_last) ks_requests_done++;
        ks_beats++;
      end else if (!grace(1'b0) && !grace(1'b1)) begin
        $fatal(1, "key stream: beat mismatch at cycle %0d", cycle);
      end
    end
  end

  // ==========================================================================
  // Write queue driver
  // ==========================================================================
  typedef struct {
    logic [`BXM_DOUT_W-1:0] uop;
    logic [511:0]           data;
    int                     id;
  } dout_item_t;

  dout_item_t dout_q              [$];
  int         dout_order          [$];
  int         dout_next_id = 0;
  int         dout_done_count = 0;

  always @(posedge clk) begin
    if (rst || (dout_valid && killed[dout_uop[`BXM_DOUT_JOB]])) begin
      dout_valid <= 1'b0;
    end else if (!dout_valid || dout_ready) begin
      if (dout_q.size() != 0 && ($urandom % 100) >= 20) begin
        dout_item_t item;
        item = dout_q.pop_front();
        dout_uop   <= item.uop;
        dout_data  <= item.data;
        dout_valid <= 1'b1;
      end else begin
        dout_valid <= 1'b0;
      end
    end
  end

  function automatic int push_dout(input bit job, input logic [1:0] kind, input int lp,
                                   input int logn, input longint unsigned addr, input int bytes,
                                   input longint after, input bit first, input logic [511:0] data);
    dout_item_t item;
    item.uop = '0;
    item.uop[`BXM_DOUT_JOB]   = job;
    item.uop[`BXM_DOUT_KIND]  = kind;
    item.uop[`BXM_DOUT_LP]    = 9'(lp);
    item.uop[`BXM_DOUT_LOGN]  = 2'(logn - 12);
    item.uop[`BXM_DOUT_ADDR]  = 40'(addr);
    item.uop[`BXM_DOUT_BYTES] = 24'(bytes);
    item.uop[`BXM_DOUT_AFTER] = 32'(after);
    item.uop[`BXM_DOUT_FIRST] = first;
    item.data = data;
    item.id = dout_next_id++;
    dout_order.push_back(item.id);
    dout_q.push_back(item);
    return item.id;
  endfunction

  int     dout_done_ids  [$];
  longint dout_done_cycle[int];
  always @(posedge clk) begin
    if (!rst && dout_done) begin
      if (dout_order.size() == 0) $fatal(1, "dout_done with nothing queued");
      dout_done_cycle[dout_order[0]] = cycle;
      dout_done_ids.push_back(dout_order.pop_front());
      dout_done_count++;
    end
  end

  // ==========================================================================
  // Control write driver
  // ==========================================================================
  dout_item_t dctl_q              [$];
  int         dctl_order          [$];
  int         dctl_next_id = 0;
  int         dctl_done_count = 0;
  int         dctl_gap_pct = 20;
  int         dctl_shown = -1;
  int         dctl_job_of         [int];
  longint     dctl_accept_cycle   [int];
  longint     dctl_w_cycle        [int];
  longint     dctl_done_cycle     [int];

  always @(posedge clk) begin
    if (!rst && dctl_valid && dctl_ready) dctl_accept_cycle[dctl_shown] = cycle;
    if (rst || (dctl_valid && killed[dctl_uop[`BXM_DOUT_JOB]])) begin
      dctl_valid <= 1'b0;
    end else if (!dctl_valid || dctl_ready) begin
      if (dctl_q.size() != 0 && ($urandom % 100) >= dctl_gap_pct) begin
        dout_item_t item;
        item = dctl_q.pop_front();
        dctl_uop   <= item.uop;
        dctl_data  <= item.data;
        dctl_valid <= 1'b1;
        dctl_shown = item.id;
      end else begin
        dctl_valid <= 1'b0;
      end
    end
  end

  function automatic int push_dctl(input bit job, input logic [1:0] kind,
                                   input longint unsigned addr, input logic [511:0] data);
    dout_item_t item;
    item.uop = '0;
    item.uop[`BXM_DOUT_JOB] = job;
    item.uop[`BXM_DOUT_KIND] = kind;
    item.uop[`BXM_DOUT_ADDR] = 40'(addr);
    item.data = data;
    item.id = dctl_next_id++;
    dctl_job_of[item.id] = job;
    dctl_order.push_back(item.id);
    dctl_q.push_back(item);
    return item.id;
  endfunction

  always @(posedge clk) begin
    if (!rst && dctl_done) begin
      int id;
      if (dctl_order.size() == 0) $fatal(1, "dctl_done with nothing queued");
      id = dctl_order.pop_front();
      dctl_done_cycle[id] = cycle;
      dctl_done_count++;
    end
  end

  // Last W beat of each control write, paired with its AW in order, since W
  // may run ahead of AW
  longint unsigned aw_order   [$];
  longint          w_end_order[$];
  int              ctl_watch  [longint unsigned];
  always @(posedge clk) begin
    if (!rst && awvalid && awready) aw_order.push_back(longint'(awaddr));
    if (!rst && wvalid && wready && wlast) w_end_order.push_back(cycle);
    while (aw_order.size() != 0 && w_end_order.size() != 0) begin
      longint unsigned addr;
      longint          w_end;
      addr  = aw_order.pop_front();
      w_end = w_end_order.pop_front();
      if (ctl_watch.exists(addr)) begin
        dctl_w_cycle[ctl_watch[addr]] = w_end;
        ctl_watch.delete(addr);
      end
    end
    if (rst) begin
      aw_order.delete();
      w_end_order.delete();
    end
  end

  // ==========================================================================
  // Fetch and slot-load clients
  // ==========================================================================
  typedef struct {
    logic [AXI_DW-1:0] data;
    bit                last;
    bit                err;
  } rsp_t;

  rsp_t f_exp [$];
  rsp_t sl_exp[$];

  always @(posedge clk) begin
    if (!rst && f_rsp_valid) begin
      rsp_t expected;
      if (f_exp.size() == 0) $fatal(1, "fetch: unexpected beat");
      expected = f_exp.pop_front();
      if ((!expected.err && f_rsp_data !== expected.data) || f_rsp_last !== expected.last || f_rsp_err !== expected.err)
        $fatal(1, "fetch: beat mismatch at cycle %0d", cycle);
    end
    if (!rst && sl_rsp_valid) begin
      rsp_t expected;
      if (sl_exp.size() == 0) $fatal(1, "slot load: unexpected beat");
      expected = sl_exp.pop_front();
      if ((!expected.err && sl_rsp_data !== expected.data) || sl_rsp_last !== expected.last
          || sl_rsp_err !== expected.err)
        $fatal(1, "slot load: beat mismatch at cycle %0d", cycle);
    end
  end

  task automatic simple_request(input bit slot_client, input longint unsigned addr, input int bytes,
                                input bit err);
    rsp_t rsp;
    int   beats = bytes / BEAT_BYTES;
    for (int k = 0; k < beats; k++) begin
      rsp.data = memory_beat(addr + longint'(k) * BEAT_BYTES);
      rsp.last = (k == beats - 1);
      rsp.err  = err;
      if (slot_client) sl_exp.push_back(rsp);
      else f_exp.push_back(rsp);
    end
    @(posedge clk);
    if (slot_client) begin
      sl_req_valid <= 1'b1;
      sl_req_addr  <= 40'(addr);
      sl_req_bytes <= 24'(bytes);
      do @(posedge clk); while (!sl_req_ready);
      sl_req_valid <= 1'b0;
    end else begin
      f_req_valid <= 1'b1;
      f_req_addr  <= 40'(addr);
      f_req_bytes <= 24'(bytes);
      do @(posedge clk); while (!f_req_ready);
      f_req_valid <= 1'b0;
    end
  endtask

  // ==========================================================================
  // CRC reports, errors, RREADY
  // ==========================================================================
  logic [31:0] crc_acc    [2] [4];
  int          crc_reports[2] [4];
  int          err_reports[2];

  task automatic clear_crc();
    for (int j = 0; j < 2; j++)
      for (int b = 0; b < 4; b++) begin
        crc_acc[j][b] = 32'd0;
        crc_reports[j][b] = 0;
      end
    err_reports[0] = 0;
    err_reports[1] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst && crc_valid) begin
      if (killed[crc_job] && !grace(crc_job)) $fatal(1, "CRC report for killed job %0d", crc_job);
      crc_acc[crc_job][crc_body] ^= crc_value;
      crc_reports[crc_job][crc_body]++;
    end
    if (!rst && dma_err_valid) begin
      if (killed[dma_err_job] && !grace(dma_err_job))
        $fatal(1, "error report for killed job %0d", dma_err_job);
      err_reports[dma_err_job]++;
    end
    if (!rst && rvalid && !rready)
      $fatal(1, "RREADY low with read data waiting at cycle %0d", cycle);
  end

  function automatic void expect_crc(input string name, input bit job, input logic [1:0] body,
                                     input logic [31:0] expected, input int reports);
    if (crc_reports[job][body] != reports)
      $fatal(1, "%s: %0d CRC reports, expected %0d", name, crc_reports[job][body], reports);
    if (~crc_acc[job][body] !== expected)
      $fatal(1, "%s: CRC %08h, expected %08h", name, ~crc_acc[job][body], expected);
  endfunction

  // Outstanding reads per ID, from the bus
  int outstanding_reads = 0;
  int outstanding_job_ids = 0;
  always @(posedge clk) begin
    if (rst) begin
      outstanding_reads   <= 0;
      outstanding_job_ids <= 0;
    end else begin
      outstanding_reads <= outstanding_reads + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      outstanding_job_ids <= outstanding_job_ids + int'(arvalid && arready && arid < 28)
          - int'(rvalid && rready && rlast && rid < 28);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_idle(input string name);
    longint start = cycle;
    while (din_q.size() != 0 || ks_q.size() != 0 || dout_q.size() != 0 || din_order.size() != 0
           || dout_order.size() != 0 || exp_ks.size() != 0 || exp_ing.size() != 0 || f_exp.size() != 0
           || sl_exp.size() != 0 || dctl_q.size() != 0 || dctl_order.size() != 0 || !dma_idle
           || din_valid || dout_valid || dctl_valid || ks_req_valid) begin
      @(posedge clk);
      if (cycle - start > 400_000)
        $fatal(
            1,
            "%s: no progress (din %0d dout %0d ing %0d ks %0d)",
            name,
            din_order.size(),
            dout_order.size(),
            exp_ing.size(),
            exp_ks.size()
        );
    end
    wait_cycles(60);
  endtask

  function automatic longint unsigned random_addr(input longint unsigned base);
    return base + 64 * longint'($urandom % 256);
  endfunction

  function automatic void check_rows(input string name, input int lp, input longint unsigned addr,
                                     input int bytes);
    for (int row = 0; row < bytes / ROW_BYTES; row++) begin
      logic [LANES*36-1:0] expected;
      for (int lane = 0; lane < LANES; lane++)
      expected[36*lane+:36] = u_mem.peek(addr + 8 * (row * LANES + lane)) [35:0];
      if (!spad_rows.exists({9'(lp), 10'(row)}))
        $fatal(1, "%s: LP %0d row %0d never written", name, lp, row);
      if (spad_rows[{9'(lp), 10'(row)}] !== expected)
        $fatal(1, "%s: LP %0d row %0d data mismatch", name, lp, row);
    end
  endfunction

  function automatic void check_written_lp(input string name, input int lp,
                                           input longint unsigned addr, input int bytes);
    for (int word = 0; word < bytes / 8; word++) begin
      logic [63:0] expected = {28'd0, spad_value(lp, word / LANES, word % LANES)};
      if (u_mem.peek(addr + 8 * word) !== expected)
        $fatal(
            1,
            "%s: word %0d at %010h is %016h, expected %016h",
            name,
            word,
            addr + 8 * word,
            u_mem.peek(
                addr + 8 * word
            ),
            expected
        );
    end
  endfunction

  function automatic logic [31:0] crc_of_lp(input int lp, input int bytes);
    logic [63:0] words[$];
    for (int word = 0; word < bytes / 8; word++)
    words.push_back({28'd0, spad_value(lp, word / LANES, word % LANES)});
    return crc_words(words);
  endfunction

  localparam longint unsigned REGION = 40'h01_0000_0000;
  localparam longint unsigned MIB = 1 << 20;

  int seed;
  int din_job_of [int];
  int dout_job_of[int];

  // --------------------------------------------------------------------------
  // Kill helpers
  // --------------------------------------------------------------------------
  task automatic kill(input bit job);
    int kept[$];
    @(posedge clk);
    kill_valid <= 1'b1;
    kill_job   <= job;
    @(posedge clk);
    kill_valid <= 1'b0;
    killed[job]     = 1'b1;
    kill_cycle[job] = cycle;
    purge_job(job);
    foreach (din_order[i]) if (din_job_of[din_order[i]] != job) kept.push_back(din_order[i]);
    din_order = kept;
    kept.delete();
    foreach (dout_order[i]) if (dout_job_of[dout_order[i]] != job) kept.push_back(dout_order[i]);
    dout_order = kept;
    kept.delete();
    foreach (dctl_order[i]) if (dctl_job_of[dctl_order[i]] != job) kept.push_back(dctl_order[i]);
    dctl_order = kept;
    begin
      din_item_t  din_kept [$];
      ks_item_t   ks_kept  [$];
      dout_item_t dout_kept[$];
      dout_item_t dctl_kept[$];
      foreach (din_q[i]) if (din_q[i].uop[`BXM_DIN_JOB] != job) din_kept.push_back(din_q[i]);
      foreach (ks_q[i]) if (ks_q[i].job != job) ks_kept.push_back(ks_q[i]);
      foreach (dout_q[i]) if (dout_q[i].uop[`BXM_DOUT_JOB] != job) dout_kept.push_back(dout_q[i]);
      foreach (dctl_q[i]) if (dctl_q[i].uop[`BXM_DOUT_JOB] != job) dctl_kept.push_back(dctl_q[i]);
      dctl_q = dctl_kept;
      din_q  = din_kept;
      ks_q   = ks_kept;
      dout_q = dout_kept;
    end
  endtask

  task automatic wait_kill_ack(input string name, output longint drain);
    longint start = kill_cycle[0] > kill_cycle[1] ? kill_cycle[0] : kill_cycle[1];
    while (!kill_ack) begin
      @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "%s: no kill_ack after %0d cycles", name, cycle - start);
    end
    drain = cycle - start;
  endtask

  // --------------------------------------------------------------------------
  // Ingest at every N, headers between bodies
  // --------------------------------------------------------------------------
  task automatic test_ingest();
    for (int logn = 12; logn <= LOGN_MAX; logn++) begin
      int bytes = (1 << logn) * 8;
      longint unsigned body_addr = random_addr(REGION + longint'(logn) * 4 * MIB);
      longint unsigned hdr_addr = random_addr(REGION + longint'(logn) * 4 * MIB + 2 * MIB);
      bit job = 1'(logn);
      clear_crc();
      fill_memory(body_addr, bytes);
      fill_memory(hdr_addr, 128);
      din_job_of[din_next_id] = job;
      push_din(job, `BXM_DIN_HEADER, `BXM_BODY_A, 0, logn, hdr_addr, 64, 0, 1'b0, 1'b0);
      din_job_of[din_next_id] = job;
      push_din(job, `BXM_DIN_BODYLP, `BXM_BODY_A, logn, logn, body_addr, bytes, 0, 1'b1, 1'b0);
      din_job_of[din_next_id] = !job;
      push_din(!job, `BXM_DIN_HEADER, `BXM_BODY_B, 0, logn, hdr_addr + 64, 64, 0, 1'b0, 1'b0);
      wait_until_idle("ingest");
      check_rows("ingest", logn, body_addr, bytes);
      expect_crc("ingest", job, `BXM_BODY_A, crc_memory(body_addr, bytes), 1);
      $display("ingest N=%0d: %0d beats, CRC %08h", 1 << logn, bytes / BEAT_BYTES,
               ~crc_acc[job][`BXM_BODY_A]);
    end
  endtask

  // --------------------------------------------------------------------------
  // CRC over random transfer orders and 4 KiB splits
  // --------------------------------------------------------------------------
  task automatic test_crc_order(input int round);
    longint unsigned base = REGION + 64 * MIB + longint'(round) * MIB + 64 * longint'($urandom % 64);
    int bytes = 64 * (256 + int'($urandom % 768));
    longint unsigned cuts[$];
    longint unsigned starts[$];
    longint unsigned ends[$];
    int order[$];
    bit job = 1'(round);
    longint unsigned position;

    clear_crc();
    fill_memory(base, bytes);

    // Cut points on 4 KiB pages and at random 64-byte offsets
    position = base;
    while (position < base + bytes) begin
      longint unsigned next;
      if ($urandom % 2) next = ((position >> 12) + 1) << 12;
      else next = position + 64 * (1 + longint'($urandom % 48));
      if (next > base + bytes) next = base + bytes;
      starts.push_back(position);
      ends.push_back(next);
      position = next;
    end
    for (int k = 0; k < starts.size(); k++) order.push_back(k);
    order.shuffle();

    foreach (order[i]) begin
      int k = order[i];
      push_ks(job, starts[k], int'(ends[k] - starts[k]), longint'(base + bytes - ends[k]),
              starts[k] == base, 1'b0);
    end
    wait_until_idle("crc order");
    expect_crc("crc order", job, `BXM_BODY_KEY, crc_memory(base, bytes), starts.size());
    $display("crc order %0d: %0d bytes in %0d transfers, CRC %08h", round, bytes, starts.size(),
             ~crc_acc[job][`BXM_BODY_KEY]);
  endtask

  // A body of four LPs read in random order
  task automatic test_crc_lps();
    int bytes = 4096 * 8;
    longint unsigned base = REGION + 96 * MIB + 64 * longint'($urandom % 64);
    int order[$] = '{0, 1, 2, 3};
    clear_crc();
    fill_memory(base, 4 * bytes);
    order.shuffle();
    foreach (order[i]) begin
      int k = order[i];
      din_job_of[din_next_id] = 0;
      push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_B, 40 + k, 12, base + longint'(k) * bytes, bytes,
               longint'((3 - k) * bytes), k == 0, 1'b0);
    end
    wait_until_idle("crc lps");
    for (int k = 0; k < 4; k++) check_rows("crc lps", 40 + k, base + longint'(k) * bytes, bytes);
    expect_crc("crc lps", 1'b0, `BXM_BODY_B, crc_memory(base, 4 * bytes), 4);
    $display("crc lps: order %p, CRC %08h", order, ~crc_acc[0][`BXM_BODY_B]);
  endtask

  // --------------------------------------------------------------------------
  // Writes: LP bodies, headers and completions
  // --------------------------------------------------------------------------
  task automatic test_writes();
    for (int logn = 12; logn <= LOGN_MAX; logn++) begin
      int bytes = (1 << logn) * 8;
      longint unsigned addr = random_addr(REGION + 128 * MIB + longint'(logn) * 4 * MIB);
      bit job = 1'(logn);
      clear_crc();
      dout_job_of[dout_next_id] = job;
      void'(push_dout(job, `BXM_DOUT_BODYLP, 100 + logn, logn, addr, bytes, 0, 1'b1, '0));
      wait_until_idle("writes");
      check_written_lp("writes", 100 + logn, addr, bytes);
      expect_crc("writes", job, `BXM_BODY_RES, crc_of_lp(100 + logn, bytes), 1);
      $display("write N=%0d: %0d bytes, CRC %08h", 1 << logn, bytes, ~crc_acc[job][`BXM_BODY_RES]);
    end
  endtask

  task automatic test_inline();
    longint unsigned hdr_addr = random_addr(REGION + 160 * MIB);
    longint unsigned cq_addr = REGION + 161 * MIB;
    logic [511:0] header;
    logic [127:0] entry[4];
    for (int k = 0; k < 16; k++) header[32*k+:32] = $urandom;
    fill_memory(cq_addr, 128);
    begin
      logic [63:0] prior[16];
      for (int k = 0; k < 16; k++) prior[k] = u_mem.peek(cq_addr + 8 * k);
      dout_job_of[dout_next_id] = 1;
      void'(push_dout(1'b1, `BXM_DOUT_HEADER, 0, 12, hdr_addr, 64, 0, 1'b0, header));
      for (int slot = 0; slot < 4; slot++) begin
        logic [511:0] data = '0;
        entry[slot] = {$urandom, $urandom, $urandom, $urandom};
        data[127:0] = entry[slot];
        dout_job_of[dout_next_id] = slot % 2;
        void'(push_dout(
            1'(slot), `BXM_DOUT_CPL, 0, 12, cq_addr + 16 * (2 * slot), 16, 0, 1'b0, data
        ));
      end
      wait_until_idle("inline");
      for (int k = 0; k < 8; k++)
      if (u_mem.peek(hdr_addr + 8 * k) !== header[64*k+:64])
        $fatal(1, "inline: header word %0d wrong", k);
      for (int slot = 0; slot < 8; slot++) begin
        logic [127:0] expected = (slot % 2 == 0) ? entry[slot/2] : {prior[2*slot+1], prior[2*slot]};
        logic [127:0] actual = {
          u_mem.peek(cq_addr + 16 * slot + 8), u_mem.peek(cq_addr + 16 * slot)
        };
        if (actual !== expected)
          $fatal(1, "inline: completion slot %0d is %032h, expected %032h", slot, actual, expected);
      end
    end
    $display("inline: header and 4 completions written");
  endtask

  // --------------------------------------------------------------------------
  // Bus errors on reads and writes, including the last beat
  // --------------------------------------------------------------------------
  task automatic test_errors();
    int bytes = 4096 * 8;
    longint unsigned body_addr = REGION + 200 * MIB;
    longint unsigned key_addr = REGION + 202 * MIB;
    longint unsigned wr_addr = REGION + 204 * MIB;
    longint unsigned fetch_addr = REGION + 206 * MIB;

    clear_crc();
    fill_memory(body_addr, bytes);
    fill_memory(key_addr, 8192);
    fill_memory(fetch_addr, 4096);

    // Last beat of an LP body, SLVERR
    u_mem.add_error_window(body_addr + bytes - 64, body_addr + bytes, "slverr", "read");
    din_job_of[din_next_id] = 0;
    push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 60, 12, body_addr, bytes, 0, 1'b1, 1'b1);
    wait_until_idle("read slverr");
    if (err_reports[0] != 1) $fatal(1, "read slverr: %0d reports for job 0", err_reports[0]);
    u_mem.clear_error_windows();

    // First beat of a key transfer, DECERR
    u_mem.add_error_window(key_addr, key_addr + 64, "decerr", "read");
    push_ks(1'b1, key_addr, 8192, 0, 1'b1, 1'b1);
    wait_until_idle("read decerr");
    if (err_reports[1] != 1) $fatal(1, "read decerr: %0d reports for job 1", err_reports[1]);
    u_mem.clear_error_windows();

    // Fetch and slot load see the response per beat
    u_mem.add_error_window(fetch_addr, fetch_addr + 64, "decerr", "read");
    simple_request(1'b0, fetch_addr, BEAT_BYTES, 1'b1);
    simple_request(1'b1, fetch_addr + 2048, 2048, 1'b0);
    wait_until_idle("simple errors");
    u_mem.clear_error_windows();

    // Last beat of an LP write, SLVERR
    u_mem.add_error_window(wr_addr + bytes - 64, wr_addr + bytes, "slverr", "write");
    dout_job_of[dout_next_id] = 1;
    void'(push_dout(1'b1, `BXM_DOUT_BODYLP, 61, 12, wr_addr, bytes, 0, 1'b1, '0));
    wait_until_idle("write slverr");
    if (err_reports[1] != 2) $fatal(1, "write slverr: %0d reports for job 1", err_reports[1] - 1);
    if (err_reports[0] != 1) $fatal(1, "write slverr: job 0 reported");
    u_mem.clear_error_windows();

    // DECERR on several bursts of one write, still one report
    u_mem.add_error_window(wr_addr + 8192, wr_addr + 12288, "decerr", "write");
    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_BODYLP, 62, 12, wr_addr, bytes, 0, 1'b1, '0));
    wait_until_idle("write decerr");
    if (err_reports[0] != 2) $fatal(1, "write decerr: %0d reports for job 0", err_reports[0] - 1);
    u_mem.clear_error_windows();

    // SLVERR on a control write among the failing bursts of a body, one report each
    u_mem.add_error_window(wr_addr + 8192, wr_addr + 12288, "decerr", "write");
    u_mem.add_error_window(wr_addr + MIB, wr_addr + MIB + 64, "slverr", "write");
    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_BODYLP, 63, 12, wr_addr, bytes, 0, 1'b1, '0));
    wait_cycles(60);
    void'(push_dctl(1'b0, `BXM_DOUT_HEADER, wr_addr + MIB, '0));
    wait_until_idle("control slverr");
    if (err_reports[0] != 4) $fatal(1, "control slverr: %0d reports for job 0", err_reports[0] - 2);
    u_mem.clear_error_windows();
    $display(
        "errors: read SLVERR, read DECERR, fetch DECERR, write SLVERR and DECERR, control SLVERR each reported once");
  endtask

  // --------------------------------------------------------------------------
  // Kill with every read ID outstanding
  // --------------------------------------------------------------------------
  task automatic test_kill_reads();
    int bytes = (1 << LOGN_MAX) * 8;
    longint unsigned body_addr = REGION + 300 * MIB;
    longint unsigned key_addr = REGION + 304 * MIB;
    longint unsigned other_addr = REGION + 308 * MIB;
    longint unsigned fetch_addr = REGION + 310 * MIB;
    longint drain;
    longint start;

    u_mem.set_latency(200, 200);
    clear_crc();
    fill_memory(body_addr, bytes);
    fill_memory(key_addr, 65536);
    fill_memory(other_addr, 4096 * 8);
    fill_memory(fetch_addr, 8192);

    din_job_of[din_next_id] = 1;
    push_din(1'b1, `BXM_DIN_BODYLP, `BXM_BODY_A, 70, LOGN_MAX, body_addr, bytes, 0, 1'b1, 1'b0);
    din_job_of[din_next_id] = 0;
    push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 71, 12, other_addr, 4096 * 8, 0, 1'b1, 1'b0);
    push_ks(1'b1, key_addr, 65536, 0, 1'b1, 1'b0);
    fork
      simple_request(1'b0, fetch_addr, 32 * BEAT_BYTES, 1'b0);
      simple_request(1'b1, fetch_addr + 4096, 32 * BEAT_BYTES, 1'b0);
    join

    start = cycle;
    while (outstanding_reads != 32) begin
      @(posedge clk);
      if (cycle - start > 2000)
        $fatal(1, "kill reads: only %0d reads outstanding", outstanding_reads);
    end
    kill(1'b1);
    wait_kill_ack("kill reads", drain);
    $display("kill reads: 32 reads outstanding at kill, kill_ack after %0d cycles", drain);
    if (drain > 1000) $fatal(1, "kill reads: drain of %0d cycles", drain);
    wait_until_idle("kill reads");
    wait_cycles(10);
    killed[1] = 1'b0;
    check_rows("kill reads", 71, other_addr, 4096 * 8);
    expect_crc("kill reads", 1'b0, `BXM_BODY_A, crc_memory(other_addr, 4096 * 8), 1);

    // Ingest alone, so no other client hides an early acknowledge
    din_job_of[din_next_id] = 1;
    push_din(1'b1, `BXM_DIN_BODYLP, `BXM_BODY_A, 73, LOGN_MAX, body_addr, bytes, 0, 1'b1, 1'b0);
    start = cycle;
    while (outstanding_reads != 22) begin
      @(posedge clk);
      if (cycle - start > 2000)
        $fatal(1, "kill ingest: only %0d reads outstanding", outstanding_reads);
    end
    kill(1'b1);
    wait_kill_ack("kill ingest", drain);
    if (outstanding_job_ids != 0)
      $fatal(1, "kill ingest: ack with %0d reads outstanding", outstanding_job_ids);
    $display("kill ingest: 22 reads outstanding at kill, kill_ack after %0d cycles", drain);
    wait_until_idle("kill ingest");
    wait_cycles(10);
    killed[1] = 1'b0;

    // The job index is reused at once
    clear_crc();
    din_job_of[din_next_id] = 1;
    push_din(1'b1, `BXM_DIN_BODYLP, `BXM_BODY_A, 72, 12, other_addr, 4096 * 8, 0, 1'b1, 1'b0);
    wait_until_idle("kill reads reuse");
    check_rows("kill reads reuse", 72, other_addr, 4096 * 8);
    expect_crc("kill reads reuse", 1'b1, `BXM_BODY_A, crc_memory(other_addr, 4096 * 8), 1);
    u_mem.set_latency(20, 200);
  endtask

  // Kill in the middle of a write-back
  task automatic test_kill_writes();
    int bytes = (1 << LOGN_MAX) * 8;
    longint unsigned addr = REGION + 320 * MIB;
    longint unsigned hdr_addr = REGION + 330 * MIB;
    logic [511:0] header;
    longint drain;

    for (int k = 0; k < 16; k++) header[32*k+:32] = $urandom;
    dout_job_of[dout_next_id] = 1;
    void'(push_dout(1'b1, `BXM_DOUT_BODYLP, 80, LOGN_MAX, addr, bytes, 0, 1'b1, '0));
    wait_cycles(300);
    kill(1'b1);
    wait_kill_ack("kill writes", drain);
    $display("kill writes: kill_ack after %0d cycles", drain);
    wait_until_idle("kill writes");
    killed[1] = 1'b0;

    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_HEADER, 0, 12, hdr_addr, 64, 0, 1'b0, header));
    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_BODYLP, 81, 12, addr, 32768, 0, 1'b1, '0));
    wait_until_idle("kill writes after");
    if (u_mem.peek(hdr_addr) !== header[63:0]) $fatal(1, "kill writes: later header missing");
    check_written_lp("kill writes after", 81, addr, 32768);
  endtask

  // --------------------------------------------------------------------------
  // Throughput at 200 cycles of read latency
  // --------------------------------------------------------------------------
  // Ingest and key stream rates for one memory order and scratchpad grant rate
  task automatic measure_reads(input int grant_pct, output real ingest_rate, output real key_rate);
    int bytes = (1 << LOGN_MAX) * 8;
    int beats = bytes / BEAT_BYTES;
    longint unsigned body_addr = REGION + 500 * MIB;
    longint unsigned key_addr = REGION + 510 * MIB;
    longint start;

    fill_memory(body_addr, bytes);
    fill_memory(key_addr, bytes);
    clear_crc();
    spw_ready_pct = grant_pct;

    // Ingest alone
    start = cycle;
    din_job_of[din_next_id] = 0;
    push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 120, LOGN_MAX, body_addr, bytes, 0, 1'b1, 1'b0);
    wait (din_done_count != 0 && din_order.size() == 0);
    ingest_rate = real'(beats) / real'(cycle - start - 200);
    wait_until_idle("throughput ingest");
    check_rows("throughput ingest", 120, body_addr, bytes);

    // Key stream alone, in 1 KiB requests
    start = cycle;
    for (int k = 0; k < bytes / 1024; k++)
      push_ks(1'b1, key_addr + 1024 * k, 1024, longint'(bytes - 1024 * (k + 1)), k == 0, 1'b0);
    wait (exp_ks.size() == 0);
    key_rate = real'(beats) / real'(cycle - start - 200);
    wait_until_idle("throughput key");
    expect_crc("throughput key", 1'b1, `BXM_BODY_KEY, crc_memory(key_addr, bytes), bytes / 1024);
  endtask

  // R channel as the bench sees it
  longint r_offered = 0;
  longint r_taken = 0;
  always @(posedge clk) begin
    if (!rst) begin
      r_offered <= r_offered + longint'(rvalid);
      r_taken   <= r_taken + longint'(rvalid && rready);
    end
  end

  // Client and R beats over a window in the middle of a long stream of 4 LPs
  // of ingest, of key requests, or of both at once. The ingest bus carries
  // both streams, so its count is the combined rate.
  localparam int STREAM_LPS = 4;
  localparam int WARMUP = 1024;
  localparam int WINDOW = 4096;

  task automatic stream_rate(input bit ingest, input bit keys, output real client_rate,
                             output real bus_rate);
    int bytes = (1 << LOGN_MAX) * 8;
    longint unsigned body_addr = REGION + 520 * MIB;
    longint unsigned key_addr = REGION + 530 * MIB;
    longint start;
    int beats0;
    longint taken0;
    longint offered0;

    clear_crc();
    start  = cycle;
    beats0 = ing_beats + ks_beats;
    if (ingest) begin
      fill_memory(body_addr, STREAM_LPS * bytes);
      for (int lp = 0; lp < STREAM_LPS; lp++) begin
        din_job_of[din_next_id] = 0;
        push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 140 + lp, LOGN_MAX, body_addr + lp * bytes, bytes, 0,
                 1'b1, 1'b0);
      end
    end
    if (keys) begin
      fill_memory(key_addr, STREAM_LPS * bytes);
      for (int k = 0; k < STREAM_LPS * bytes / 1024; k++)
        push_ks(1'b1, key_addr + 1024 * k, 1024, longint'(STREAM_LPS * bytes - 1024 * (k + 1)), k == 0,
                1'b0);
    end

    wait (ing_beats + ks_beats != beats0);
    wait_cycles(WARMUP);
    beats0   = ingest ? ing_beats : ks_beats;
    taken0   = r_taken;
    offered0 = r_offered;
    wait_cycles(WINDOW);
    client_rate = real'((ingest ? ing_beats : ks_beats) - beats0) / real'(WINDOW);
    bus_rate    = real'(r_taken - taken0) / real'(WINDOW);
    if (r_offered - offered0 != r_taken - taken0)
      $fatal(1, "throughput: %0d R beats offered, %0d taken", r_offered - offered0, r_taken - taken0);

    wait_until_idle("throughput stream");
    if (ingest) begin
      for (int lp = 0; lp < STREAM_LPS; lp++)
        check_rows("throughput stream", 140 + lp, body_addr + lp * bytes, bytes);
    end
    if (keys)
      expect_crc("throughput stream", 1'b1, `BXM_BODY_KEY, crc_memory(key_addr, STREAM_LPS * bytes),
                 STREAM_LPS * bytes / 1024);
  endtask

  // The memory model hands out every due burst a beat at a time, so a lone
  // LP ends with its last bursts interleaved and drained in order. The rate
  // target is therefore checked inside a long stream, where the bench counts
  // the R beats offered and taken and the beats each client received.
  localparam real READ_TARGET = 0.98;

  task automatic test_throughput();
    int bytes = (1 << LOGN_MAX) * 8;
    int beats = bytes / BEAT_BYTES;
    longint start;
    real ingest_rate;
    real key_rate;
    real ingest_ordered;
    real key_ordered;
    real write_rate;
    real ingest_stream;
    real ingest_bus;
    real key_stream;
    real key_bus;
    real both_stream;
    real both_bus;

    u_mem.set_latency(200, 200);
    u_mem.set_backpressure(0);
    ks_ready_pct = 100;
    din_gap_pct  = 0;

    // Interleaved returns, every row granted at once
    measure_reads(100, ingest_rate, key_rate);
    stream_rate(1'b1, 1'b0, ingest_stream, ingest_bus);
    stream_rate(1'b0, 1'b1, key_stream, key_bus);
    stream_rate(1'b1, 1'b1, both_stream, both_bus);

    // In-order returns, half the scratchpad cycles granted at random
    u_mem.set_reorder(1'b0);
    measure_reads(50, ingest_ordered, key_ordered);
    u_mem.set_reorder(1'b1);
    spw_ready_pct = 100;

    // Write-back alone
    start = cycle;
    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_BODYLP, 121, LOGN_MAX, REGION + 508 * MIB, bytes, 0, 1'b1, '0));
    wait (dout_order.size() == 0);
    write_rate = real'(beats) / real'(cycle - start - 200);
    wait_until_idle("throughput write");

    $display("throughput at 200-cycle latency, beats per cycle: write %.2f", write_rate);
    $display("  interleaved streams of %0d LPs: ingest %.3f (R %.3f), key stream %.3f (R %.3f), both %.3f (R %.3f)",
             STREAM_LPS, ingest_stream, ingest_bus, key_stream, key_bus, both_stream, both_bus);
    $display("  interleaved returns, one LP: ingest %.2f, key stream %.2f", ingest_rate, key_rate);
    $display("  in-order returns, 50%% row grants: ingest %.2f, key stream %.2f", ingest_ordered,
             key_ordered);
    if (ingest_ordered < READ_TARGET || key_ordered < READ_TARGET)
      $fatal(1, "throughput: in-order read rate below %.2f beats per cycle", READ_TARGET);
    if (ingest_stream < READ_TARGET || key_stream < READ_TARGET || both_stream < READ_TARGET)
      $fatal(1, "throughput: interleaved read rate below %.2f beats per cycle", READ_TARGET);
    if (ingest_bus < READ_TARGET || key_bus < READ_TARGET || both_bus < READ_TARGET)
      $fatal(1, "throughput: interleaved R channel below %.2f beats per cycle", READ_TARGET);
    u_mem.set_latency(20, 200);
    u_mem.set_backpressure(10);
    ks_ready_pct  = 70;
    din_gap_pct   = 30;
    spw_ready_pct = 60;
  endtask

  // --------------------------------------------------------------------------
  // Control writes behind a long body of the other job
  // --------------------------------------------------------------------------
  localparam int BURST_BEATS = 16;
  localparam int WR_LATENCY = 200;
  localparam int CTL_W_BOUND = 2 * BURST_BEATS + 8;
  localparam int CTL_DONE_BOUND = CTL_W_BOUND + WR_LATENCY + BURST_BEATS;

  task automatic test_control();
    int bytes = (1 << LOGN_MAX) * 8;
    longint unsigned body_addr = REGION + 800 * MIB;
    longint unsigned hdr_addr = REGION + 810 * MIB;
    longint unsigned cq_addr = REGION + 811 * MIB;
    longint unsigned addr[8];
    logic [511:0] data[8];
    int ids[8];
    int legacy_id;
    longint queued;
    longint legacy;
    longint worst_w = 0;
    longint worst_done = 0;
    logic [511:0] legacy_header;

    u_mem.set_latency(WR_LATENCY, WR_LATENCY);
    u_mem.set_backpressure(0);
    spr_ready_pct = 100;
    dctl_gap_pct  = 0;
    fill_memory(cq_addr, 8 * BEAT_BYTES);
    for (int k = 0; k < 16; k++) legacy_header[32*k+:32] = $urandom;

    // Body of job 1, then a header of job 0 through the body queue
    dout_job_of[dout_next_id] = 1;
    void'(push_dout(1'b1, `BXM_DOUT_BODYLP, 200, LOGN_MAX, body_addr, bytes, 0, 1'b1, '0));
    dout_job_of[dout_next_id] = 0;
    legacy_id =
        push_dout(1'b0, `BXM_DOUT_HEADER, 0, 12, hdr_addr + 1024, 64, 0, 1'b0, legacy_header);
    queued = cycle;
    wait_cycles(400);

    // Headers and completions of job 0 on the control queue
    for (int k = 0; k < 8; k++) begin
      logic [1:0] kind = (k % 2 == 0) ? `BXM_DOUT_HEADER : `BXM_DOUT_CPL;
      for (int w = 0; w < 16; w++) data[k][32*w+:32] = $urandom;
      if (kind == `BXM_DOUT_HEADER) addr[k] = hdr_addr + 64 * longint'(k);
      else addr[k] = cq_addr + BEAT_BYTES * longint'(k) + 16 * longint'(k % (BEAT_BYTES / 16));
      if (dout_order.size() == 0) $fatal(1, "control: body ended before control write %0d", k);
      ids[k] = push_dctl(1'b0, kind, addr[k], data[k]);
      ctl_watch[(addr[k]/BEAT_BYTES)*BEAT_BYTES] = ids[k];
      wait_cycles(180);
    end
    while (dctl_order.size() != 0) @(posedge clk);
    if (dout_order.size() == 0) $fatal(1, "control: body ended before the control writes");
    wait_until_idle("control");

    for (int k = 0; k < 8; k++) begin
      longint w_time = dctl_w_cycle[ids[k]] - dctl_accept_cycle[ids[k]];
      longint done_time = dctl_done_cycle[ids[k]] - dctl_accept_cycle[ids[k]];
      if (w_time > worst_w) worst_w = w_time;
      if (done_time > worst_done) worst_done = done_time;
      if (w_time > CTL_W_BOUND)
        $fatal(1, "control: write %0d took %0d cycles to its W beat", k, w_time);
      if (done_time > CTL_DONE_BOUND)
        $fatal(1, "control: write %0d took %0d cycles to dctl_done", k, done_time);
      if (k % 2 == 0) begin
        for (int w = 0; w < 8; w++)
        if (u_mem.peek(addr[k] + 8 * w) !== data[k][64*w+:64])
          $fatal(1, "control: header %0d word %0d wrong", k, w);
      end else if ({u_mem.peek(addr[k] + 8), u_mem.peek(addr[k])} !== data[k][127:0]) begin
        $fatal(1, "control: completion %0d wrong", k);
      end
    end
    check_written_lp("control", 200, body_addr, bytes);
    legacy = dout_done_cycle[legacy_id] - queued;
    if (u_mem.peek(hdr_addr + 1024) !== legacy_header[63:0])
      $fatal(1, "control: header on the body queue missing");
    $display(
        "control: behind a %0d-beat body, W beat within %0d cycles, dctl_done within %0d cycles",
        bytes / BEAT_BYTES, worst_w, worst_done);
    $display("control: the same header on the body queue took %0d cycles", legacy);

    u_mem.set_latency(20, 200);
    u_mem.set_backpressure(10);
    spr_ready_pct = 60;
    dctl_gap_pct  = 20;
  endtask

  // --------------------------------------------------------------------------
  // Mixed traffic on every client at once
  // --------------------------------------------------------------------------
  task automatic test_mixed();
    longint unsigned base = REGION + 400 * MIB;
    logic [511:0] headers[6];
    clear_crc();
    fill_memory(base, 8 * 32768);
    for (int k = 0; k < 6; k++) begin
      for (int w = 0; w < 16; w++) headers[k][32*w+:32] = $urandom;
      void'(push_dctl(1'(k), `BXM_DOUT_HEADER, base + 6 * MIB + 64 * longint'(k), headers[k]));
      din_job_of[din_next_id] = k % 2;
      push_din(1'(k), `BXM_DIN_BODYLP, `BXM_BODY_A, 90 + k, 12, base + longint'(k) * 32768, 32768,
               0, 1'b1, 1'b0);
      push_ks(1'(k + 1), base + longint'(k) * 32768 + 1024, 4096 + 64 * k, 0, 1'b1, 1'b0);
      dout_job_of[dout_next_id] = k % 2;
      void'(push_dout(
          1'(k),
          `BXM_DOUT_BODYLP,
          110 + k,
          12,
          base + 4 * MIB + longint'(k) * 32768,
          32768,
          0,
          1'b1,
          '0
      ));
    end
    fork
      simple_request(1'b0, base + 64, 64, 1'b0);
      simple_request(1'b1, base + 8192, 8192, 1'b0);
    join
    wait_until_idle("mixed");
    for (int k = 0; k < 6; k++) begin
      check_rows("mixed", 90 + k, base + longint'(k) * 32768, 32768);
      check_written_lp("mixed", 110 + k, base + 4 * MIB + longint'(k) * 32768, 32768);
      for (int w = 0; w < 8; w++)
      if (u_mem.peek(base + 6 * MIB + 64 * longint'(k) + 8 * w) !== headers[k][64*w+:64])
        $fatal(1, "mixed: control header %0d word %0d wrong", k, w);
    end
    $display("mixed: 6 ingest, 6 key, 6 write and 6 control transfers with fetch and slot load");
  endtask


  // --------------------------------------------------------------------------
  // Reset in mid-traffic, then an access in the first cycle after it
  // --------------------------------------------------------------------------
  // Heavy back-pressure on every port
  task automatic test_backpressure();
    spw_ready_pct = 15;
    spr_ready_pct = 15;
    ks_ready_pct  = 20;
    u_mem.set_backpressure(50);
    test_mixed();
    spw_ready_pct = 60;
    spr_ready_pct = 60;
    ks_ready_pct  = 70;
    u_mem.set_backpressure(10);
  endtask

  task automatic test_kill_random(input int round);
    bit victim = 1'(round);
    bit survivor = !victim;
    bit survivor_first = 1'($urandom % 2);
    int big = (1 << LOGN_MAX) * 8;
    longint unsigned base = REGION + 700 * MIB + longint'(round) * 8 * MIB;
    longint drain;

    clear_crc();
    fill_memory(base, 65536);
    fill_memory(base + MIB, big);
    fill_memory(base + 2 * MIB, 65536);
    for (int k = 0; k < 2; k++) begin
      if ((k == 0) == survivor_first) begin
        din_job_of[din_next_id] = survivor;
        push_din(survivor, `BXM_DIN_BODYLP, `BXM_BODY_A, 140 + round, 12, base, 32768, 0, 1'b1,
                 1'b0);
        push_ks(survivor, base + 32768, 8192, 0, 1'b1, 1'b0);
        dout_job_of[dout_next_id] = survivor;
        void'(push_dout(
            survivor, `BXM_DOUT_BODYLP, 150 + round, 12, base + 4 * MIB, 32768, 0, 1'b1, '0
        ));
      end else begin
        din_job_of[din_next_id] = victim;
        push_din(victim, `BXM_DIN_BODYLP, `BXM_BODY_A, 160 + round, LOGN_MAX, base + MIB, big, 0,
                 1'b1, 1'b0);
        push_ks(victim, base + 2 * MIB, 32768, 0, 1'b1, 1'b0);
        dout_job_of[dout_next_id] = victim;
        void'(push_dout(
            victim, `BXM_DOUT_BODYLP, 170 + round, LOGN_MAX, base + 5 * MIB, big, 0, 1'b1, '0
        ));
      end
    end
    begin
      logic [511:0] victim_header = {16{$urandom}};
      void'(push_dctl(victim, `BXM_DOUT_HEADER, base + 6 * MIB, victim_header));
      void'(push_dctl(survivor, `BXM_DOUT_HEADER, base + 6 * MIB + 64, {16{32'(round)}}));
    end
    wait_cycles(50 + int'($urandom % 1500));
    kill(victim);
    wait_kill_ack("kill random", drain);
    wait_until_idle("kill random");
    wait_cycles(10);
    killed[victim] = 1'b0;
    check_rows("kill random", 140 + round, base, 32768);
    check_written_lp("kill random", 150 + round, base + 4 * MIB, 32768);
    expect_crc("kill random", survivor, `BXM_BODY_A, crc_memory(base, 32768), 1);
    expect_crc("kill random", survivor, `BXM_BODY_KEY, crc_memory(base + 32768, 8192), 1);
    expect_crc("kill random", survivor, `BXM_BODY_RES, crc_of_lp(150 + round, 32768), 1);
    if (u_mem.peek(base + 6 * MIB + 64) !== {2{32'(round)}})
      $fatal(1, "kill random: control header of job %0d missing", survivor);
    $display("kill random %0d: job %0d killed, kill_ack after %0d cycles, job %0d intact", round,
             victim, drain, survivor);
  endtask

  // Software reset: no new burst from two cycles on, drain, kills, clear
  longint stop_cycle = -1;
  longint ar_first = -1;
  longint aw_first = -1;
  int     stop_late = 0;
  int     acks_seen = 0;

  always @(posedge clk) begin
    if (rst) begin
      ar_first = -1;
      aw_first = -1;
    end else begin
      if (kill_ack) acks_seen++;
      if (arvalid && ar_first < 0) ar_first = cycle;
      if (awvalid && aw_first < 0) aw_first = cycle;
      if (arvalid && arready) begin
        if (stop_cycle >= 0 && ar_first > stop_cycle + 2) stop_late++;
        ar_first = -1;
      end
      if (awvalid && awready) begin
        if (stop_cycle >= 0 && aw_first > stop_cycle + 2) stop_late++;
        aw_first = -1;
      end
    end
  end

  // Client queues and expected traffic, dropped by a reset
  task automatic clear_expected();
    din_q.delete();
    ks_q.delete();
    dout_q.delete();
    exp_ing.delete();
    exp_key.delete();
    exp_ks.delete();
    din_order.delete();
    dout_order.delete();
    dctl_q.delete();
    dctl_order.delete();
    f_exp.delete();
    sl_exp.delete();
  endtask

  task automatic test_soft_stop();
    int bytes = (1 << LOGN_MAX) * 8;
    longint unsigned base = REGION + 560 * MIB;
    longint start;
    longint drain;

    u_mem.set_latency(200, 200);
    clear_crc();
    fill_memory(base, bytes);
    fill_memory(base + 4 * MIB, bytes);
    fill_memory(base + 8 * MIB, 65536);
    fill_memory(base + 12 * MIB, 65536);

    din_job_of[din_next_id] = 1;
    push_din(1'b1, `BXM_DIN_BODYLP, `BXM_BODY_A, 140, LOGN_MAX, base, bytes, 0, 1'b1, 1'b0);
    din_job_of[din_next_id] = 0;
    push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 141, LOGN_MAX, base + 4 * MIB, bytes, 0, 1'b1, 1'b0);
    push_ks(1'b1, base + 8 * MIB, 65536, 0, 1'b1, 1'b0);
    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_BODYLP, 142, LOGN_MAX, base + 16 * MIB, bytes, 0, 1'b1, '0));
    simple_request(1'b1, base + 12 * MIB, 65536, 1'b0);

    start = cycle;
    while (outstanding_reads < 24) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "soft stop: only %0d reads outstanding", outstanding_reads);
    end

    @(posedge clk);
    srst_req   <= 1'b1;
    stop_cycle = cycle;
    stop_late  = 0;
    $display("soft stop: %0d reads outstanding at the request", outstanding_reads);

    // Data of the bursts in flight still arrives and drains
    while (outstanding_reads != 0) begin
      @(posedge clk);
      if (cycle - stop_cycle > 2000)
        $fatal(1, "soft stop: %0d reads still outstanding", outstanding_reads);
    end
    drain = cycle - stop_cycle;

    // Kills one at a time as bxm_cmd sends them, job 0 first while an entry
    // of job 1 heads the ingest queue
    acks_seen = 0;
    kill(1'b0);
    start = cycle;
    while (acks_seen < 1) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "soft stop: no kill_ack for job 0");
    end
    kill(1'b1);
    start = cycle;
    while (!dma_idle || acks_seen < 2) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "soft stop: not idle after the kills");
    end
    if (stop_late != 0) $fatal(1, "soft stop: %0d bursts offered after the request", stop_late);
    $display("soft stop: reads drained %0d cycles after the request, no burst offered after it",
             drain);

    // The one-cycle clear that ends a software reset
    rst <= 1'b1;
    @(posedge clk);
    srst_req <= 1'b0;
    stop_cycle = -1;
    clear_expected();
    rst <= 1'b0;
    killed[0] = 1'b0;
    killed[1] = 1'b0;
    wait_cycles(4);
    clear_crc();
    u_mem.set_latency(20, 200);
  endtask

  task automatic test_reset();
    longint unsigned base = REGION + 600 * MIB;
    longint start;
    rsp_t rsp;

    fill_memory(base, 8 * 32768);
    din_job_of[din_next_id] = 0;
    push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 130, 12, base, 32768, 0, 1'b1, 1'b0);
    push_ks(1'b1, base + 32768, 16384, 0, 1'b1, 1'b0);
    dout_job_of[dout_next_id] = 0;
    void'(push_dout(1'b0, `BXM_DOUT_BODYLP, 131, 12, base + 4 * MIB, 32768, 0, 1'b1, '0));
    start = cycle;
    while (outstanding_reads < 20) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "reset: traffic never started");
    end
    wait_cycles(int'($urandom % 64));

    rst <= 1'b1;
    @(posedge clk);
    clear_expected();
    wait_cycles(4);
    clear_crc();

    // Fetch request up in the first cycle out of reset
    for (int k = 0; k < 4; k++) begin
      rsp.data = memory_beat(base + 64 * MIB + longint'(k) * BEAT_BYTES);
      rsp.last = (k == 3);
      rsp.err  = 1'b0;
      f_exp.push_back(rsp);
    end
    rst         <= 1'b0;
    f_req_valid <= 1'b1;
    f_req_addr  <= 40'(base + 64 * MIB);
    f_req_bytes <= 24'(4 * BEAT_BYTES);
    @(posedge clk);
    if (!f_req_ready) $fatal(1, "reset: fetch request refused in the first cycle after reset");
    f_req_valid <= 1'b0;

    din_job_of[din_next_id] = 0;
    push_din(1'b0, `BXM_DIN_BODYLP, `BXM_BODY_A, 132, 12, base + 65536, 32768, 0, 1'b1, 1'b0);
    dout_job_of[dout_next_id] = 1;
    void'(push_dout(1'b1, `BXM_DOUT_BODYLP, 133, 12, base + 5 * MIB, 32768, 0, 1'b1, '0));
    wait_until_idle("reset");
    check_rows("reset", 132, base + 65536, 32768);
    check_written_lp("reset", 133, base + 5 * MIB, 32768);
    expect_crc("reset", 1'b0, `BXM_BODY_A, crc_memory(base + 65536, 32768), 1);
    expect_crc("reset", 1'b1, `BXM_BODY_RES, crc_of_lp(133, 32768), 1);
    $display("reset: mid-traffic reset, then fetch, ingest and write-back completed");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    f_req_valid  = 1'b0;
    sl_req_valid = 1'b0;
    kill_valid   = 1'b0;
    kill_job     = 1'b0;
    srst_req     = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    u_mem.set_seed(seed);
    u_mem.set_latency(20, 200);
    u_mem.set_reorder(1'b1);
    u_mem.set_backpressure(10);
    repeat (8) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);

    test_ingest();
    for (int round = 0; round < 6; round++) test_crc_order(round);
    test_crc_lps();
    test_writes();
    test_inline();
    test_errors();
    test_mixed();
    test_backpressure();
    test_kill_reads();
    test_kill_writes();
    test_throughput();
    test_control();
    for (int round = 0; round < 8; round++) test_kill_random(round);
    test_soft_stop();
    test_reset();

    if (u_mem.interleave_seen == 0 || u_mem.reorder_seen == 0)
      $fatal(1, "memory model never reordered");
    $display("reads reordered %0d, interleaved %0d, ingest beats %0d, key beats %0d",
             u_mem.reorder_seen, u_mem.interleave_seen, ing_beats, ks_beats);
    $display("TEST PASSED");
    $finish;
  end

endmodule
