// ============================================================================
// bxm_sksc_sva.sv : conversion, constant and reset checks bound to bxm_sksc
// ============================================================================
bind bxm_sksc bxm_conv_sva #(
    .LANES(LANES)
) u_bxm_sksc_sva (
    .clk        (clk),
    .rst        (rst),
    .uop_valid  (uop_valid),
    .uop_ready  (uop_ready),
    .uop_done   (uop_done),
    .kill_valid (kill_valid),
    .kill_job   (kill_job),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_write  (req_write),
    .req_lp     (req_lp),
    .req_row    (req_row),
    .req_wdata  (req_wdata),
    .rd_valid   (rd_valid),
    .c_req_valid(c_req_valid),
    .c_req_ready(c_req_ready),
    .c_req_addr (c_req_addr),
    .state_reg  (u_control.state_reg),
    .job_reg    (u_control.job_reg),
    .rd_inflight(u_io.rd_inflight_reg),
    .rq_count   (u_io.rq_count),
    .x_full     (u_io.x_full_reg),
    .x_write    (u_io.ld_write),
    .x_read     (u_io.x_rd_en),
    .red_valid  (s7_red),
    .red_mi     (rec7[R_MI+:5]),
    .y_write    (y_write),
    .y_read     (y_read),
    .w_write    (w_write),
    .w_read     (w_read)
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

bind bxm_sksc bxm_sksc_const_sva u_bxm_sksc_const_sva (
    .clk           (clk),
    .rst           (rst),
    .flushing      (flushing),
    .quiet         (quiet),
    .c_req_valid   (c_req_valid),
    .loader_pending(u_loader.pending_reg),
    .loader_hold   (u_loader.hold_reg),
    .loader_aborted(const_aborted),
    .fold_issue    (u_const.fold_issue),
    .fold_busy     (const_busy),
    .fold_pending  (u_const.loaded && !u_const.fold_done_reg)
);

// Slices of every group and the constant block
bind bxm_sksc_group bxm_block_reset_sva #(
    .INPUTS(5)
) u_bxm_sksc_slice_reset_sva (
    .clk        (clk),
    .rst        (rst),
    .block_rst  (rst_reg),
    .block_input({mul_valid_reg, acc_valid_reg, red_valid_reg, v_write_reg, gamma_write_reg})
);

bind bxm_sksc bxm_block_reset_sva #(
    .INPUTS(2)
) u_bxm_sksc_const_reset_sva (
    .clk        (clk),
    .rst        (rst),
    .block_rst  (const_rst_reg),
    .block_input({const_start_reg, c_rsp_valid_reg})
);
