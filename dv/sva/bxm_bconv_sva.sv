// ============================================================================
// bxm_bconv_sva.sv : conversion and slice reset checks bound to bxm_bconv
// ============================================================================
bind bxm_bconv bxm_conv_sva #(
    .LANES(LANES)
) u_bxm_bconv_sva (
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
    .w_write    (1'b0),
    .w_read     (1'b0)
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

// Slices of group 0, standing for every group
bind bxm_bconv bxm_block_reset_sva #(
    .INPUTS(6)
) u_bxm_bconv_slice_reset_sva (
    .clk(clk),
    .rst(rst),
    .block_rst(group_rst[0]),
    .block_input({
      group_mul_valid[0],
      group_acc_valid[0],
      group_red_valid[0],
      group_r_pre_write[0],
      group_r_write[0],
      group_z_write[0]
    })
);
