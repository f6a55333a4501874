// ============================================================================
// bxm_axil_checker.sv : AXI4-Lite protocol checker for the register port
// ============================================================================
module bxm_axil_checker #(
    parameter int AW              = 16,
    parameter int DW              = 32,
    parameter int MAX_OUTSTANDING = 4,
    parameter bit DUT_GATED       = 1
) (
    input logic            clk,
    input logic            rst,
    input logic            awvalid,
    input logic            awready,
    input logic [  AW-1:0] awaddr,
    input logic            wvalid,
    input logic            wready,
    input logic [  DW-1:0] wdata,
    input logic [DW/8-1:0] wstrb,
    input logic            bvalid,
    input logic            bready,
    input logic [     1:0] bresp,
    input logic            arvalid,
    input logic            arready,
    input logic [  AW-1:0] araddr,
    input logic            rvalid,
    input logic            rready,
    input logic [  DW-1:0] rdata,
    input logic [     1:0] rresp
);

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // --------------------------------------------------------------------------
  // Outstanding counts
  // --------------------------------------------------------------------------
  int  aw_count;
  int  w_count;
  int  ar_count;

  always @(posedge clk) begin
    if (rst) begin
      aw_count <= 0;
      w_count  <= 0;
      ar_count <= 0;
    end else begin
      aw_count <= aw_count + int'(aw_fire) - int'(b_fire);
      w_count  <= w_count + int'(w_fire) - int'(b_fire);
      ar_count <= ar_count + int'(ar_fire) - int'(r_fire);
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
  else $error("axil_checker: a ready or valid is high during reset");

  // The engine gates its own valids and readies with rst, so they are low
  // from the first reset cycle as well. Bench models clear DUT_GATED.
  a_reset_quiet_slave :
  assert property (@(posedge clk) rst |-> !DUT_GATED || (!awready && !wready && !arready && !bvalid && !rvalid))
  else $error("axil_checker: an engine ready or valid is high in the first reset cycle");

  a_reset_no_transfer :
  assert property (@(posedge clk) rst |-> !aw_fire && !w_fire && !ar_fire && !b_fire && !r_fire)
  else $error("axil_checker: transfer accepted during reset");

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {awvalid, wvalid, bvalid, arvalid, rvalid, awready, wready, bready, arready, rready}
  ))
  else $error("axil_checker: X on a valid or ready");

  // ==========================================================================
  // Valid held until ready, payload stable
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid)
  else $error("axil_checker: AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> $stable(awaddr))
  else $error("axil_checker: AWADDR changed while stalled");

  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid)
  else $error("axil_checker: WVALID dropped before WREADY");
  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> $stable({wdata, wstrb}))
  else $error("axil_checker: W payload changed while stalled");

  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid)
  else $error("axil_checker: BVALID dropped before BREADY");
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> $stable(bresp))
  else $error("axil_checker: BRESP changed while stalled");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid)
  else $error("axil_checker: ARVALID dropped before ARREADY");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> $stable(araddr))
  else $error("axil_checker: ARADDR changed while stalled");

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid)
  else $error("axil_checker: RVALID dropped before RREADY");
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> $stable({rdata, rresp}))
  else $error("axil_checker: R payload changed while stalled");

  // ==========================================================================
  // Responses follow requests
  // ==========================================================================
  a_b_requested :
  assert property (@(posedge clk) disable iff (rst) b_fire |-> aw_count > 0 && w_count > 0)
  else $error("axil_checker: write response before address and data");
  a_r_requested :
  assert property (@(posedge clk) disable iff (rst) r_fire |-> ar_count > 0)
  else $error("axil_checker: read data with no read outstanding");

  a_outstanding :
  assert property (@(posedge clk) disable iff (rst)
                   aw_count <= MAX_OUTSTANDING && w_count <= MAX_OUTSTANDING && ar_count <= MAX_OUTSTANDING)
  else $error("axil_checker: more than %0d transactions outstanding", MAX_OUTSTANDING);

endmodule
