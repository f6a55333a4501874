// ============================================================================
// bxm_axi4_checker.sv : AXI4 protocol checker for the memory port
// ============================================================================
module bxm_axi4_checker #(
    parameter int DW         = 512,
    parameter int IW         = 5,
    parameter int AW         = 40,
    parameter int MAX_READS  = 32,
    parameter int MAX_WRITES = 32,
    parameter int MAX_BEATS  = 16,
    parameter bit DUT_GATED  = 1
) (
    input logic            clk,
    input logic            rst,
    input logic            awvalid,
    input logic            awready,
    input logic [  IW-1:0] awid,
    input logic [  AW-1:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            wvalid,
    input logic            wready,
    input logic [  DW-1:0] wdata,
    input logic [DW/8-1:0] wstrb,
    input logic            wlast,
    input logic            bvalid,
    input logic            bready,
    input logic [  IW-1:0] bid,
    input logic [     1:0] bresp,
    input logic            arvalid,
    input logic            arready,
    input logic [  IW-1:0] arid,
    input logic [  AW-1:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            rvalid,
    input logic            rready,
    input logic [  IW-1:0] rid,
    input logic [  DW-1:0] rdata,
    input logic [     1:0] rresp,
    input logic            rlast
);

  localparam int IDS = 1 << IW;
  localparam logic [1:0] BURST_INCR = 2'b01;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // --------------------------------------------------------------------------
  // Read bookkeeping per ID
  // --------------------------------------------------------------------------
  int  rd_lens                      [IDS] [$];
  int  rd_pending                   [IDS];
  int  rd_head_len                  [IDS];
  int  rd_beat                      [IDS];
  int  rd_total;

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < IDS; i++) begin
        rd_lens[i].delete();
        rd_pending[i]  <= 0;
        rd_head_len[i] <= 0;
        rd_beat[i]     <= 0;
      end
      rd_total <= 0;
    end else begin
      if (r_fire && rd_lens[rid].size() != 0) begin
        if (rd_beat[rid] >= rd_lens[rid][0]) begin
          void'(rd_lens[rid].pop_front());
          rd_beat[rid] <= 0;
        end else begin
          rd_beat[rid] <= rd_beat[rid] + 1;
        end
      end
      if (ar_fire) rd_lens[arid].push_back(int'(arlen));
      for (int i = 0; i < IDS; i++) begin
        rd_pending[i]  <= rd_lens[i].size();
        rd_head_len[i] <= (rd_lens[i].size() != 0) ? rd_lens[i][0] : 0;
      end
      rd_total <= rd_total + int'(ar_fire) - int'(r_fire && rlast);
    end
  end

  // --------------------------------------------------------------------------
  // Write bookkeeping, W bursts may lead their AW
  // --------------------------------------------------------------------------
  int            aw_lens      [  $];
  logic [IW-1:0] aw_ids       [  $];
  int            w_early      [  $];
  int            w_beat;
  int            w_head_len;
  bit            w_head_known;
  bit            w_early_bad;
  int            b_allowed    [IDS];
  int            wr_total;

  always @(posedge clk) begin
    int granted[IDS];
    if (rst) begin
      aw_lens.delete();
      aw_ids.delete();
      w_early.delete();
      w_beat       <= 0;
      w_head_len   <= 0;
      w_head_known <= 1'b0;
      w_early_bad  <= 1'b0;
      for (int i = 0; i < IDS; i++) b_allowed[i] <= 0;
      wr_total <= 0;
    end else begin
      for (int i = 0; i < IDS; i++) granted[i] = 0;
      w_early_bad <= 1'b0;
      if (aw_fire) begin
        aw_lens.push_back(int'(awlen));
        aw_ids.push_back(awid);
      end
      if (w_fire) begin
        if (wlast) begin
          w_early.push_back(w_beat + 1);
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // Pair finished W bursts with their addresses
      while (w_early.size() != 0 && aw_lens.size() != 0) begin
        if (w_early[0] != aw_lens[0] + 1) w_early_bad <= 1'b1;
        granted[aw_ids[0]]++;
        void'(w_early.pop_front());
        void'(aw_lens.pop_front());
        void'(aw_ids.pop_front());
      end

      for (int i = 0; i < IDS; i++) begin
        b_allowed[i] <= b_allowed[i] + granted[i] - int'(b_fire && bid == i);
      end
      w_head_known <= (aw_lens.size() != 0) && (w_early.size() == 0);
      w_head_len   <= (aw_lens.size() != 0) ? aw_lens[0] : 0;
      wr_total     <= wr_total + int'(aw_fire) - int'(b_fire);
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Checked from the second reset cycle on, because synchronous flops are
  // still unknown in the first one. A request in the first cycle after reset is legal.
  a_reset_quiet :
  assert property (@(posedge clk) rst |=> !rst || (!awvalid && !wvalid && !arvalid && !bready && !rready
                                                   && !awready && !wready && !arready && !bvalid && !rvalid))
  else $error("axi4_checker: a ready or valid is high during reset");

  // The engine gates its own valids and readies with rst, so they are low
  // from the first reset cycle as well. Bench models clear DUT_GATED.
  a_reset_quiet_master :
  assert property (@(posedge clk) rst |-> !DUT_GATED || (!awvalid && !wvalid && !arvalid && !bready && !rready))
  else $error("axi4_checker: an engine ready or valid is high in the first reset cycle");

  a_reset_no_transfer :
  assert property (@(posedge clk) rst |-> !aw_fire && !w_fire && !ar_fire && !b_fire && !r_fire)
  else $error("axi4_checker: transfer accepted during reset");

  // ==========================================================================
  // Known valids and readies
  // ==========================================================================
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {awvalid, wvalid, bvalid, arvalid, rvalid, awready, wready, bready, arready, rready}
  ))
  else $error("axi4_checker: X on a valid or ready");

  // ==========================================================================
  // Valid held until ready, payload stable
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid)
  else $error("axi4_checker: AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("axi4_checker: AW payload changed while stalled");

  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid)
  else $error("axi4_checker: WVALID dropped before WREADY");
  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("axi4_checker: W payload changed while stalled");

  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid)
  else $error("axi4_checker: BVALID dropped before BREADY");
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> $stable({bid, bresp}))
  else $error("axi4_checker: B payload changed while stalled");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid)
  else $error("axi4_checker: ARVALID dropped before ARREADY");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("axi4_checker: AR payload changed while stalled");

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid)
  else $error("axi4_checker: RVALID dropped before RREADY");
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("axi4_checker: R payload changed while stalled");

  // ==========================================================================
  // Burst shape, the engine's own limits
  // ==========================================================================
  a_aw_incr :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awburst == BURST_INCR && int'(awlen) < MAX_BEATS)
  else $error("axi4_checker: AW burst is not INCR of at most %0d beats", MAX_BEATS);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst)
                   awvalid |-> int'(awaddr[11:0]) + ((int'(awlen) + 1) << awsize) <= 4096)
  else $error("axi4_checker: AW burst at %h crosses 4 KiB", awaddr);

  a_ar_incr :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arburst == BURST_INCR && int'(arlen) < MAX_BEATS)
  else $error("axi4_checker: AR burst is not INCR of at most %0d beats", MAX_BEATS);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (rst)
                   arvalid |-> int'(araddr[11:0]) + ((int'(arlen) + 1) << arsize) <= 4096)
  else $error("axi4_checker: AR burst at %h crosses 4 KiB", araddr);

  // ==========================================================================
  // Last flags and responses
  // ==========================================================================
  a_wlast :
  assert property (@(posedge clk) disable iff (rst) w_fire && w_head_known |-> wlast == (w_beat == w_head_len))
  else $error("axi4_checker: WLAST on beat %0d of a %0d-beat burst", w_beat, w_head_len + 1);
  a_wlast_early_data :
  assert property (@(posedge clk) disable iff (rst) !w_early_bad)
  else $error("axi4_checker: W burst length differs from its AWLEN");
  a_w_length :
  assert property (@(posedge clk) disable iff (rst) w_fire |-> w_beat < MAX_BEATS)
  else $error("axi4_checker: W burst longer than %0d beats", MAX_BEATS);

  a_r_requested :
  assert property (@(posedge clk) disable iff (rst) r_fire |-> rd_pending[rid] != 0)
  else $error("axi4_checker: R beat for ID %0d with no read outstanding", rid);
  a_rlast :
  assert property (@(posedge clk) disable iff (rst)
                   r_fire && rd_pending[rid] != 0 |-> rlast == (rd_beat[rid] == rd_head_len[rid]))
  else
    $error(
        "axi4_checker: RLAST on beat %0d of a %0d-beat burst, ID %0d",
        rd_beat[rid],
        rd_head_len[rid] + 1,
        rid
    );

  a_b_requested :
  assert property (@(posedge clk) disable iff (rst) b_fire |-> b_allowed[bid] != 0)
  else $error("axi4_checker: B for ID %0d with no finished write", bid);

  // ==========================================================================
  // Outstanding limits
  // ==========================================================================
  a_read_limit :
  assert property (@(posedge clk) disable iff (rst) ar_fire |-> rd_total < MAX_READS)
  else $error("axi4_checker: more than %0d reads outstanding", MAX_READS);
  a_write_limit :
  assert property (@(posedge clk) disable iff (rst) aw_fire |-> wr_total < MAX_WRITES)
  else $error("axi4_checker: more than %0d writes outstanding", MAX_WRITES);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_reads_full :
  cover property (@(posedge clk) disable iff (rst) ar_fire && rd_total == MAX_READS - 1);
  c_writes_full :
  cover property (@(posedge clk) disable iff (rst) aw_fire && wr_total == MAX_WRITES - 1);
  c_read_error :
  cover property (@(posedge clk) disable iff (rst) r_fire && rresp[1]);
  c_write_error :
  cover property (@(posedge clk) disable iff (rst) b_fire && bresp[1]);
  c_read_stall :
  cover property (@(posedge clk) disable iff (rst) rvalid && !rready);
  c_data_before_address :
  cover property (@(posedge clk) disable iff (rst) w_fire && !w_head_known);
  c_reset_with_reads :
  cover property (@(posedge clk) rst && rd_total != 0);
  c_reset_with_writes :
  cover property (@(posedge clk) rst && wr_total != 0);

endmodule
