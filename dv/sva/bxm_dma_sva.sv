// ============================================================================
// bxm_dma_sva.sv : ID, burst and kill checks for bxm_dma
// ============================================================================
module bxm_dma_sva #(
    parameter integer AXI_DW = 512
) (
    input logic        clk,
    input logic        rst,
    input logic        m_arvalid,
    input logic        m_arready,
    input logic [ 4:0] m_arid,
    input logic [39:0] m_araddr,
    input logic [ 7:0] m_arlen,
    input logic        m_awvalid,
    input logic [39:0] m_awaddr,
    input logic [ 7:0] m_awlen,
    input logic        m_rvalid,
    input logic        m_rready,
    input logic [ 4:0] m_rid,
    input logic        m_rlast,
    input logic        kill_valid,
    input logic        kill_job,
    input logic        kill_ack,
    input logic [ 3:0] grant,
    input logic [ 4:0] grant_id,
    input logic        din_job,
    input logic        ks_job,
    input logic [ 1:0] kill_pending,
    input logic        srst_req,
    input logic [31:0] wr_id_busy,
    input logic [31:0] wr_id_job,
    input logic [31:0] wr_id_free,
    input logic [ 1:0] crc_push,
    input logic [ 1:0] crc_ready,
    input logic [ 1:0] crc_busy,
    input logic        body_done,
    input logic        body_done_job,
    input logic        ks_valid,
    input logic        ks_ready,
    input logic        ks_last,
    input logic        ks_data_parity,
    input logic        spw_req_valid,
    input logic        spw_req_ready,
    input logic [ 9:0] spw_req_row,
    input logic [ 8:0] spw_req_lp,
    input logic        spw_wdata_parity,
    input logic        spr_req_valid,
    input logic        spr_req_ready,
    input logic [ 9:0] spr_req_row,
    input logic [ 8:0] spr_req_lp,
    input logic        spr_rd_valid,
    input logic [ 3:0] rows_flight,
    input logic [ 3:0] rows_alloc,
    input logic        body_take,
    input logic        ctl_waiting,
    input logic [ 2:0] bursts_queued,
    input logic        ing_valid,
    input logic        ing_hdr,
    input logic [ 1:0] ing_body,
    input logic [ 4:0] ing_mi,
    input logic [27:0] pool_busy,
    input logic [27:0] pool_client,
    input logic [ 1:0] pool_pending,
    input logic [ 5:0] pool_count  [2]
);

  localparam integer BEAT_BYTES = AXI_DW / 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // --------------------------------------------------------------------------
  // Outstanding reads per ID, with the owning job
  // --------------------------------------------------------------------------
  logic [31:0] issued;
  logic [31:0] outstanding;
  logic [31:0] read_job;
  logic [31:0] issued_job;

  always_ff @(posedge clk) begin
    if (rst) begin
      issued      <= '0;
      outstanding <= '0;
    end else begin
      if (grant != 4'd0) begin
        issued[grant_id]     <= 1'b1;
        issued_job[grant_id] <= grant[0] ? din_job : (grant[1] ? ks_job : 1'b0);
      end
      if (m_arvalid && m_arready) begin
        outstanding[m_arid] <= 1'b1;
        read_job[m_arid]    <= issued_job[m_arid];
      end
      if (m_rvalid && m_rready && m_rlast) begin
        outstanding[m_rid] <= 1'b0;
        issued[m_rid]      <= 1'b0;
      end
    end
  end

  // IDs
  a_id_unique :
  assert property (grant != 4'd0 |-> !issued[grant_id]);
  a_ar_unique :
  assert property (m_arvalid && m_arready |-> !outstanding[m_arid]);
  a_r_known :
  assert property (m_rvalid && m_rready |-> outstanding[m_rid]);
  a_one_grant :
  assert property ($onehot0(grant));

  // Shares: ingest and key stream from the pool 0 to 27, fetch 28 and 29, slot load 30 and 31
  a_share_ing :
  assert property (grant[0] |-> grant_id < 5'd28);
  a_share_ks :
  assert property (grant[1] |-> grant_id < 5'd28);
  a_share_fetch :
  assert property (grant[2] |-> grant_id[4:1] == 4'd14);
  a_share_slot :
  assert property (grant[3] |-> grant_id[4:1] == 4'd15);

  // Pool shares: a client takes no ID past 14 while the other waits, and
  // never the last 6, so the ingest a key burst depends on always has room
  logic [5:0] held[2];
  always_comb begin
    held[0] = '0;
    held[1] = '0;
    for (int id = 0; id < 28; id++) begin
      if (pool_busy[id]) held[pool_client[id]] = held[pool_client[id]] + 6'd1;
    end
  end

  a_pool_floor_ing :
  assert property (held[1] <= 6'd22);
  a_pool_floor_ks :
  assert property (held[0] <= 6'd22);
  // The pool decides its ready a cycle ahead from the registered pending bits
  a_pool_share_ing :
  assert property (grant[0] && $past(pool_pending[1]) |-> held[0] < 6'd14);
  a_pool_share_ks :
  assert property (grant[1] && $past(pool_pending[0]) |-> held[1] < 6'd14);
  a_pool_count :
  assert property (held[0] == pool_count[0] && held[1] == pool_count[1]);

  c_pool_key_grown :
  cover property (held[1] == 6'd22);
  c_pool_ing_grown :
  cover property (held[0] == 6'd22);
  c_pool_returned :
  cover property (held[1] > 6'd14 && pool_pending[0] ##[1:$] held[1] <= 6'd14 && held[0] >= 6'd8);

  // Bursts
  a_ar_len :
  assert property (m_arvalid |-> m_arlen < 8'd16);
  a_aw_len :
  assert property (m_awvalid |-> m_awlen < 8'd16);
  a_ar_page :
  assert property (m_arvalid |-> {1'b0, m_araddr[11:0]} + 13'(({5'd0, m_arlen} + 13'd1) * BEAT_BYTES)
      <= 13'd4096)
  else $error("AR %010h len %0d", m_araddr, m_arlen);
  a_aw_page :
  assert property (m_awvalid |-> {1'b0, m_awaddr[11:0]} + 13'(({5'd0, m_awlen} + 13'd1) * BEAT_BYTES)
      <= 13'd4096);

  // CRC queues never overflow, their producers hold back on the count
  a_crc_room :
  assert property ((crc_push & ~crc_ready) == 2'b00);

  // A body done lets the result header go, so the CRC reports of its job
  // must all be in the check unit by then. The done leaves a register of the
  // write block, so the count is taken in the cycle of the retire.
  logic [1:0] crc_busy_retire;
  always_ff @(posedge clk) crc_busy_retire <= crc_busy;

  a_done_after_crc :
  assert property (body_done |-> !crc_busy_retire[body_done_job]);

  // Handshakes held until taken; a key beat may only be dropped by a kill
  // or a software reset
  a_ks_stable :
  assert property (ks_valid && !ks_ready && !kill_valid && kill_pending == 2'b00 && !srst_req |=>
      ks_valid && $stable(
      ks_last
  ) && $stable(
      ks_data_parity
  ));
  a_spw_stable :
  assert property (spw_req_valid && !spw_req_ready |=> spw_req_valid && $stable(
      spw_req_row
  ) && $stable(
      spw_req_lp
  ) && $stable(
      spw_wdata_parity
  ));
  a_spr_stable :
  assert property (spr_req_valid && !spr_req_ready |=> spr_req_valid && $stable(
      spr_req_row
  ) && $stable(
      spr_req_lp
  ));

  // Write-back rows always have room when they return
  a_row_expected :
  assert property (spr_rd_valid |-> rows_flight != 4'd0);
  a_row_room :
  assert property (rows_alloc <= 4'd8);

  // No body burst passes a waiting control write, and at most two body bursts
  // are ahead of one on W
  a_ctl_first :
  assert property (body_take |-> !ctl_waiting);
  a_body_lead :
  assert property (bursts_queued <= 3'd3);

  // Key beats carry the modulus of a q limb or P
  a_key_mi :
  assert property (ing_valid && !ing_hdr && ing_body == 2'd2 |-> ing_mi <= 5'd8);

  // RREADY stays high out of reset
  a_rready :
  assert property (!$past(rst) |-> m_rready);

  // --------------------------------------------------------------------------
  // Kill acknowledged only when nothing of the job is outstanding
  // --------------------------------------------------------------------------
  // The completion of a rejected command (FREE) carries JOB 0 but belongs to
  // no job, so it does not hold up the kill of job 0.
  logic [1:0] acked;
  logic [1:0] read_busy;
  logic [1:0] write_busy;

  always_comb begin
    read_busy  = 2'b00;
    write_busy = 2'b00;
    for (int id = 0; id < 32; id++) begin
      if (outstanding[id] && id < 28) read_busy[read_job[id]] = 1'b1;
      if (issued[id] && id < 28) read_busy[issued_job[id]] = 1'b1;
      if (wr_id_busy[id] && !wr_id_free[id]) write_busy[wr_id_job[id]] = 1'b1;
    end
  end

  assign acked = $past(kill_pending) & ~kill_pending;

  a_ack_reads :
  assert property (kill_ack |-> (acked & read_busy) == 2'b00);
  a_ack_writes :
  assert property (kill_ack |-> (acked & write_busy) == 2'b00);
  a_ack_pending :
  assert property (kill_ack |-> acked != 2'b00);
  a_kill_stops :
  assert property (kill_pending[0] && grant[0] |-> din_job != 1'b0);

  // Under a software reset only the command fetch is granted a read burst,
  // and no body write starts
  a_srst_reads :
  assert property (srst_req |-> (grant & 4'b1011) == 4'b0000);
  a_srst_writes :
  assert property (srst_req |-> !body_take);

  c_kill_full :
  cover property (kill_valid && outstanding == 32'hFFFF_FFFF);
  c_kill_job :
  cover property (kill_valid && kill_job);

endmodule

bind bxm_dma bxm_dma_sva #(
    .AXI_DW(AXI_DW)
) u_bxm_dma_sva (
    .clk             (clk),
    .rst             (rst),
    .m_arvalid       (m_arvalid),
    .m_arready       (m_arready),
    .m_arid          (m_arid),
    .m_araddr        (m_araddr),
    .m_arlen         (m_arlen),
    .m_awvalid       (m_awvalid),
    .m_awaddr        (m_awaddr),
    .m_awlen         (m_awlen),
    .m_rvalid        (m_rvalid),
    .m_rready        (m_rready),
    .m_rid           (m_rid),
    .m_rlast         (m_rlast),
    .kill_valid      (kill_valid),
    .kill_job        (kill_job),
    .kill_ack        (kill_ack),
    .grant           (grant),
    .grant_id        (grant_id),
    .din_job         (din_job),
    .ks_job          (ks_job),
    .kill_pending    (kill_pending_reg),
    .srst_req        (srst_req),
    .wr_id_busy      (u_wr.id_busy_reg),
    .wr_id_job       (u_wr.id_job_reg),
    .wr_id_free      (u_wr.id_free_reg),
    .crc_push        ({write_crc_push, ingest_crc_push}),
    .crc_ready       ({u_crc_write.in_ready, u_crc_ingest.in_ready}),
    .crc_busy        (crc_busy_reg),
    .body_done       (dout_done),
    .body_done_job   (u_wr.done_job),
    .ks_valid        (ks_valid),
    .ks_ready        (ks_ready),
    .ks_last         (ks_last),
    .ks_data_parity  (^ks_data),
    .spw_req_valid   (spw_req_valid),
    .spw_req_ready   (spw_req_ready),
    .spw_req_row     (spw_req_row),
    .spw_req_lp      (spw_req_lp),
    .spw_wdata_parity(^spw_req_wdata),
    .spr_req_valid   (spr_req_valid),
    .spr_req_ready   (spr_req_ready),
    .spr_req_row     (spr_req_row),
    .spr_req_lp      (spr_req_lp),
    .spr_rd_valid    (spr_rd_valid),
    .rows_flight     (u_wr.rows_flight_reg),
    .rows_alloc      (u_wr.rows_alloc_reg),
    .body_take       (u_wr.split_take),
    .ctl_waiting     (u_wr.ctl_valid_reg && !u_wr.ctl_issued_reg && !u_wr.ctl_kill),
    .bursts_queued   (u_wr.bursts_queued),
    .ing_valid       (ing_valid),
    .ing_hdr         (ing_hdr),
    .ing_body        (ing_body),
    .ing_mi          (ing_mi),
    .pool_busy       (u_pool.busy_reg),
    .pool_client     (u_pool.client_reg),
    .pool_pending    (pool_pending_reg),
    .pool_count      (u_pool.count_reg)
);

// ============================================================================
// Shared read IDs, each beat stored and read for its own client
// ============================================================================
module bxm_dma_pool_sva #(
    parameter integer IDS = 28
) (
    input logic       clk,
    input logic       rst,
    input logic [1:0] discard_job,
    input logic [1:0] alloc_valid,
    input logic [3:0] alloc_len,
    input logic       alloc_job,
    input logic [4:0] alloc_id,
    input logic       wr_valid,
    input logic [4:0] wr_id,
    input logic [1:0] read,
    input logic [4:0] read_id,
    input logic [3:0] read_beat,
    input logic [1:0] head_done,
    input logic [8:0] ram_wr_addr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  logic [IDS-1:0] open_ids;
  logic [IDS-1:0] held_ids;
  logic [    3:0] len     [IDS];
  logic [    4:0] arrived [IDS];
  logic           job     [IDS];
  logic [    4:0] order   [2][$];
  logic [    3:0] beat    [2];

  wire            alloc_fire = alloc_valid != 2'b00;
  wire            alloc_client = alloc_valid[1];
  wire            read_client = read[1];
  wire [4:0]      read_head = (order[read_client].size() != 0) ? order[read_client][0] : 5'd31;
  wire [1:0]      skip = head_done & ~read;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_ids <= '0;
      held_ids <= '0;
      order[0].delete();
      order[1].delete();
      beat[0] <= 4'd0;
      beat[1] <= 4'd0;
    end else begin
      if (wr_valid && wr_id < IDS) begin
        arrived[wr_id] <= arrived[wr_id] + 5'd1;
        if (arrived[wr_id] == {1'b0, len[wr_id]}) open_ids[wr_id] <= 1'b0;
      end
      for (int c = 0; c < 2; c++) begin
        if (order[c].size() != 0 && (skip[c] || (read[c] && read_beat == len[order[c][0]]))) begin
          held_ids[order[c][0]] <= 1'b0;
          void'(order[c].pop_front());
          beat[c] <= 4'd0;
        end else if (read[c]) begin
          beat[c] <= beat[c] + 4'd1;
        end
      end
      if (alloc_fire && alloc_id < IDS) begin
        open_ids[alloc_id] <= 1'b1;
        held_ids[alloc_id] <= 1'b1;
        len[alloc_id]      <= alloc_len;
        arrived[alloc_id]  <= 5'd0;
        job[alloc_id]      <= alloc_job;
        order[alloc_client].push_back(alloc_id);
      end
    end
  end

  // An ID is granted only when no burst on it is open or unread
  a_pool_id_free :
  assert property (alloc_fire |-> alloc_id < IDS && !open_ids[alloc_id] && !held_ids[alloc_id]);
  // Each beat is stored at its ID and beat number
  a_pool_beat_stored :
  assert property (wr_valid |-> wr_id < IDS && ram_wr_addr == {wr_id, arrived[wr_id][3:0]});
  // Each read takes the next arrived beat of the oldest burst of its client
  a_pool_read_owner :
  assert property (read != 2'b00 |-> read != 2'b11 && read_id == read_head && read_beat == beat[read_client] &&
                   {1'b0, read_beat} < arrived[read_id] && read_beat <= len[read_id]);
  // A burst is skipped only for a discarded job
  a_pool_skip_ing :
  assert property (skip[0] |-> order[0].size() != 0 && discard_job[job[order[0][0]]]);
  a_pool_skip_key :
  assert property (skip[1] |-> order[1].size() != 0 && discard_job[job[order[1][0]]]);

  c_pool_skip_open :
  cover property (skip[1] && order[1].size() != 0 && open_ids[order[1][0]]);

endmodule

bind bxm_dma_pool bxm_dma_pool_sva #(
    .IDS(IDS)
) u_pool_sva (
    .clk        (clk),
    .rst        (rst),
    .discard_job(discard_job),
    .alloc_valid(alloc_valid),
    .alloc_len  (alloc_len),
    .alloc_job  (alloc_job),
    .alloc_id   (alloc_granted_id),
    .wr_valid   (wr_valid),
    .wr_id      (wr_id),
    .read       (read),
    .read_id    (read_id),
    .read_beat  (read_beat),
    .head_done  (head_done),
    .ram_wr_addr(ram_wr_addr)
);
