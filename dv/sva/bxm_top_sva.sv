// ============================================================================
// bxm_top_sva.sv : protocol checkers bound to the top level
// ============================================================================
`include "bxm_defs.vh"

bind bxm_top bxm_axi4_checker #(
    .DW        (AXI_DW),
    .IW        (`BXM_AXI_ID_W),
    .AW        (`BXM_ADDR_W),
    .MAX_READS (32),
    .MAX_WRITES(32),
    .MAX_BEATS (16)
) u_axi4_checker (
    .clk    (clk),
    .rst    (rst),
    .awvalid(m_awvalid),
    .awready(m_awready),
    .awid   (m_awid),
    .awaddr (m_awaddr),
    .awlen  (m_awlen),
    .awsize (m_awsize),
    .awburst(m_awburst),
    .wvalid (m_wvalid),
    .wready (m_wready),
    .wdata  (m_wdata),
    .wstrb  (m_wstrb),
    .wlast  (m_wlast),
    .bvalid (m_bvalid),
    .bready (m_bready),
    .bid    (m_bid),
    .bresp  (m_bresp),
    .arvalid(m_arvalid),
    .arready(m_arready),
    .arid   (m_arid),
    .araddr (m_araddr),
    .arlen  (m_arlen),
    .arsize (m_arsize),
    .arburst(m_arburst),
    .rvalid (m_rvalid),
    .rready (m_rready),
    .rid    (m_rid),
    .rdata  (m_rdata),
    .rresp  (m_rresp),
    .rlast  (m_rlast)
);

bind bxm_top bxm_axil_checker #(
    .AW(`BXM_LITE_ADDR_W),
    .DW(`BXM_LITE_DATA_W)
) u_axil_checker (
    .clk    (clk),
    .rst    (rst),
    .awvalid(s_awvalid),
    .awready(s_awready),
    .awaddr (s_awaddr),
    .wvalid (s_wvalid),
    .wready (s_wready),
    .wdata  (s_wdata),
    .wstrb  (s_wstrb),
    .bvalid (s_bvalid),
    .bready (s_bready),
    .bresp  (s_bresp),
    .arvalid(s_arvalid),
    .arready(s_arready),
    .araddr (s_araddr),
    .rvalid (s_rvalid),
    .rready (s_rready),
    .rdata  (s_rdata),
    .rresp  (s_rresp)
);

// ----------------------------------------------------------------------------
// Micro-op ports of the datapath units
// ----------------------------------------------------------------------------
bind bxm_ntt bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(3)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);

bind bxm_mmul bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(1)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);

bind bxm_bconv bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(1)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);

bind bxm_sksc bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(1)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);

bind bxm_ksw bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(1)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);

bind bxm_auto bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(1)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);
