// ============================================================================
// bxm_gl_reset_tb.v : control outputs known after reset from X
// ============================================================================
`timescale 1ns / 1ps
`include "bxm_defs.vh"

module bxm_gl_reset_tb;

  parameter LANES = 64;
  parameter AXI_DW = 512;
  parameter LOGN_MAX = 14;
  parameter LMAX = 8;
  parameter MAC_LANES = 64;
  parameter SPAD_DEPTH = `BXM_SPAD_DEPTH;
  parameter CMD_LPS = 128;
  parameter UOP_DEPTH = 4;
  parameter UOP_TRACK = 8;
  parameter RESET_CYCLES = 16;
  parameter CHECK_CYCLES = 64;

  localparam ID_W = `BXM_AXI_ID_W;
  localparam ADDR_W = `BXM_ADDR_W;
  localparam LITE_ADDR_W = `BXM_LITE_ADDR_W;
  localparam LITE_DATA_W = `BXM_LITE_DATA_W;

  // --------------------------------------------------------------------------
  // Clock, reset and idle ports
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;

  always #1.25 clk = ~clk;

  wire                   s_awready;
  wire                   s_wready;
  wire                   s_bvalid;
  wire [            1:0] s_bresp;
  wire                   s_arready;
  wire                   s_rvalid;
  wire [LITE_DATA_W-1:0] s_rdata;
  wire [            1:0] s_rresp;
  wire                   m_awvalid;
  wire [       ID_W-1:0] m_awid;
  wire [     ADDR_W-1:0] m_awaddr;
  wire [            7:0] m_awlen;
  wire [            2:0] m_awsize;
  wire [            1:0] m_awburst;
  wire                   m_wvalid;
  wire [     AXI_DW-1:0] m_wdata;
  wire [   AXI_DW/8-1:0] m_wstrb;
  wire                   m_wlast;
  wire                   m_bready;
  wire                   m_arvalid;
  wire [       ID_W-1:0] m_arid;
  wire [     ADDR_W-1:0] m_araddr;
  wire [            7:0] m_arlen;
  wire [            2:0] m_arsize;
  wire [            1:0] m_arburst;
  wire                   m_rready;
  wire [ `BXM_RINGS-1:0] irq;

  bxm_top #(
      .LANES     (LANES),
      .AXI_DW    (AXI_DW),
      .LOGN_MAX  (LOGN_MAX),
      .LMAX      (LMAX),
      .MAC_LANES (MAC_LANES),
      .SPAD_DEPTH(SPAD_DEPTH),
      .CMD_LPS   (CMD_LPS),
      .UOP_DEPTH (UOP_DEPTH),
      .UOP_TRACK (UOP_TRACK)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .s_awvalid(1'b0),
      .s_awready(s_awready),
      .s_awaddr ({LITE_ADDR_W{1'b0}}),
      .s_wvalid (1'b0),
      .s_wready (s_wready),
      .s_wdata  ({LITE_DATA_W{1'b0}}),
      .s_wstrb  (4'd0),
      .s_bvalid (s_bvalid),
      .s_bready (1'b1),
      .s_bresp  (s_bresp),
      .s_arvalid(1'b0),
      .s_arready(s_arready),
      .s_araddr ({LITE_ADDR_W{1'b0}}),
      .s_rvalid (s_rvalid),
      .s_rready (1'b1),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .m_awvalid(m_awvalid),
      .m_awready(1'b1),
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_awsize (m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid (m_wvalid),
      .m_wready (1'b1),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .m_bvalid (1'b0),
      .m_bready (m_bready),
      .m_bid    ({ID_W{1'b0}}),
      .m_bresp  (2'b00),
      .m_arvalid(m_arvalid),
      .m_arready(1'b1),
      .m_arid   (m_arid),
      .m_araddr (m_araddr),
      .m_arlen  (m_arlen),
      .m_arsize (m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid (1'b0),
      .m_rready (m_rready),
      .m_rid    ({ID_W{1'b0}}),
      .m_rdata  ({AXI_DW{1'b0}}),
      .m_rresp  (2'b00),
      .m_rlast  (1'b0),
      .irq      (irq)
  );

  // --------------------------------------------------------------------------
  // Known-value check
  // --------------------------------------------------------------------------
  integer checked = 0;
  integer unknown = 0;
  integer unknown_at_start = 0;
  integer listing = 1;
  integer in_reset = 1;
  integer cycle = 0;

  task expect_known;
    input [8*48-1:0] name;
    input [63:0] value;
    begin
      if (listing) $display("reads %0s", name);
      if (in_reset) begin
        if (^value === 1'bx) unknown_at_start = unknown_at_start + 1;
      end else begin
        checked = checked + 1;
        if (^value === 1'bx) begin
          unknown = unknown + 1;
          $display("FAIL %0s is %b, %0d cycles after reset", name, value, cycle);
        end
      end
    end
  endtask

  `define KNOWN(signal) expect_known(`"signal`", signal)

  task check_outputs;
    begin
      // Pins
      `KNOWN(s_awready);
      `KNOWN(s_wready);
      `KNOWN(s_bvalid);
      `KNOWN(s_bresp);
      `KNOWN(s_arready);
      `KNOWN(s_rvalid);
      `KNOWN(s_rresp);
      `KNOWN(m_awvalid);
      `KNOWN(m_wvalid);
      `KNOWN(m_bready);
      `KNOWN(m_arvalid);
      `KNOWN(m_rready);
      `KNOWN(irq);

      // bxm_regs
      `KNOWN(dut.u_regs.s_awready);
      `KNOWN(dut.u_regs.s_wready);
      `KNOWN(dut.u_regs.s_bvalid);
      `KNOWN(dut.u_regs.s_bresp);
      `KNOWN(dut.u_regs.s_arready);
      `KNOWN(dut.u_regs.s_rvalid);
      `KNOWN(dut.u_regs.s_rresp);
      `KNOWN(dut.u_regs.irq);
      `KNOWN(dut.u_regs.enable);
      `KNOWN(dut.u_regs.slot_loaded);
      `KNOWN(dut.u_regs.slot_block);
      `KNOWN(dut.u_regs.srst_req);
      `KNOWN(dut.u_regs.soft_clear);
      `KNOWN(dut.u_regs.sl_req_valid);
      `KNOWN(dut.u_regs.c_req_ready);
      `KNOWN(dut.u_regs.c_rsp_valid);

      // bxm_cmd
      `KNOWN(dut.u_cmd.cpl_valid);
      `KNOWN(dut.u_cmd.err_count_valid);
      `KNOWN(dut.u_cmd.job_active);
      `KNOWN(dut.u_cmd.slot_busy);
      `KNOWN(dut.u_cmd.c_req_valid);
      `KNOWN(dut.u_cmd.srst_quiet);
      `KNOWN(dut.u_cmd.f_req_valid);
      `KNOWN(dut.u_cmd.din_valid);
      `KNOWN(dut.u_cmd.dout_valid);
      `KNOWN(dut.u_cmd.dctl_valid);
      `KNOWN(dut.u_cmd.chk_start_valid);
      `KNOWN(dut.u_cmd.scrub_valid);
      `KNOWN(dut.u_cmd.kill_valid);
      `KNOWN(dut.u_cmd.ntt_uop_valid);
      `KNOWN(dut.u_cmd.mmul_uop_valid);
      `KNOWN(dut.u_cmd.bconv_uop_valid);
      `KNOWN(dut.u_cmd.sksc_uop_valid);
      `KNOWN(dut.u_cmd.ksw_uop_valid);
      `KNOWN(dut.u_cmd.auto_uop_valid);

      // bxm_dma
      `KNOWN(dut.u_dma.f_req_ready);
      `KNOWN(dut.u_dma.f_rsp_valid);
      `KNOWN(dut.u_dma.sl_req_ready);
      `KNOWN(dut.u_dma.sl_rsp_valid);
      `KNOWN(dut.u_dma.din_ready);
      `KNOWN(dut.u_dma.din_done);
      `KNOWN(dut.u_dma.ing_valid);
      `KNOWN(dut.u_dma.ks_req_ready);
      `KNOWN(dut.u_dma.ks_valid);
      `KNOWN(dut.u_dma.dout_ready);
      `KNOWN(dut.u_dma.dout_done);
      `KNOWN(dut.u_dma.dctl_ready);
      `KNOWN(dut.u_dma.dctl_done);
      `KNOWN(dut.u_dma.dctl_err);
      `KNOWN(dut.u_dma.spw_req_valid);
      `KNOWN(dut.u_dma.spr_req_valid);
      `KNOWN(dut.u_dma.crc_valid);
      `KNOWN(dut.u_dma.dma_err_valid);
      `KNOWN(dut.u_dma.kill_ack);
      `KNOWN(dut.u_dma.dma_idle);
      `KNOWN(dut.u_dma.m_awvalid);
      `KNOWN(dut.u_dma.m_wvalid);
      `KNOWN(dut.u_dma.m_bready);
      `KNOWN(dut.u_dma.m_arvalid);
      `KNOWN(dut.u_dma.m_rready);

      // bxm_check
      `KNOWN(dut.u_check.c_req_valid);
      `KNOWN(dut.u_check.chk_hdr_valid);
      `KNOWN(dut.u_check.chk_err_valid);
      `KNOWN(dut.u_check.chk_pass_valid);

      // bxm_spad
      `KNOWN(dut.u_spad.req_ready);
      `KNOWN(dut.u_spad.rd_valid);
      `KNOWN(dut.u_spad.scrub_ready);
      `KNOWN(dut.u_spad.scrub_done);
      `KNOWN(dut.u_spad.ecc_corr);
      `KNOWN(dut.u_spad.ecc_uncorr);
      `KNOWN(dut.u_spad.ecc_err_valid);

      // bxm_ntt
      `KNOWN(dut.u_ntt.uop_ready);
      `KNOWN(dut.u_ntt.uop_done);
      `KNOWN(dut.u_ntt.kill_ack);
      `KNOWN(dut.u_ntt.req_valid);
      `KNOWN(dut.u_ntt.c_req_valid);
      `KNOWN(dut.u_ntt.ntt_active);
      `KNOWN(dut.u_ntt.ntt_fire);

      // bxm_mmul
      `KNOWN(dut.u_mmul.uop_ready);
      `KNOWN(dut.u_mmul.uop_done);
      `KNOWN(dut.u_mmul.kill_ack);
      `KNOWN(dut.u_mmul.req_valid);
      `KNOWN(dut.u_mmul.c_req_valid);
      `KNOWN(dut.u_mmul.ks_ready);

      // bxm_bconv
      `KNOWN(dut.u_bconv.uop_ready);
      `KNOWN(dut.u_bconv.uop_done);
      `KNOWN(dut.u_bconv.kill_ack);
      `KNOWN(dut.u_bconv.req_valid);
      `KNOWN(dut.u_bconv.c_req_valid);

      // bxm_sksc
      `KNOWN(dut.u_sksc.uop_ready);
      `KNOWN(dut.u_sksc.uop_done);
      `KNOWN(dut.u_sksc.kill_ack);
      `KNOWN(dut.u_sksc.req_valid);
      `KNOWN(dut.u_sksc.c_req_valid);

      // bxm_ksw
      `KNOWN(dut.u_ksw.uop_ready);
      `KNOWN(dut.u_ksw.uop_done);
      `KNOWN(dut.u_ksw.kill_ack);
      `KNOWN(dut.u_ksw.req_valid);
      `KNOWN(dut.u_ksw.c_req_valid);
      `KNOWN(dut.u_ksw.ks_req_valid);
      `KNOWN(dut.u_ksw.ks_ready);
      `KNOWN(dut.u_ksw.key_valid);

      // bxm_auto
      `KNOWN(dut.u_auto.uop_ready);
      `KNOWN(dut.u_auto.uop_done);
      `KNOWN(dut.u_auto.kill_ack);
      `KNOWN(dut.u_auto.req_valid);
      `KNOWN(dut.u_auto.c_req_valid);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Every register starts at X, as Icarus leaves it, and the first pass
  // only counts what is unknown then. Checks run on the falling edge, away
  // from the flops' sampling edge.
  initial begin
    #0.1 check_outputs;
    listing  = 0;
    in_reset = 0;
    $display("%0d outputs unknown before the first clock edge", unknown_at_start);

    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs;
    end
    if (unknown == 0 && checked > 0) begin
      $display("%0d outputs known on each of %0d cycles after %0d reset cycles", checked / CHECK_CYCLES,
               CHECK_CYCLES, RESET_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("%0d unknown values among %0d reads", unknown, checked);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
