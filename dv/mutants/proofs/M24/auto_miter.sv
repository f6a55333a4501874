// ============================================================================
// auto_miter.sv : bxm_auto against a mutant copy
// ============================================================================
module miter (
    input wire          clk,
    input wire          rst,
    input wire          uop_valid,
    input wire [95:0]   uop,
    input wire          kill_valid,
    input wire          kill_job,
    input wire          req_ready,
    input wire          rd_valid,
    input wire [575:0]  rd_data,
    input wire          c_req_ready,
    input wire          c_rsp_valid,
    input wire [63:0]   c_rsp_data
);

  localparam [1:0] ST_IDLE = 2'd0;

  // Register probes
  // The proof script connects each probe to the flattened register, because
  // the Yosys front end takes no hierarchical reference.
  wire            gold_ack_reg;
  wire            gate_ack_reg;
  wire [1727:0]   gold_asm_reg;
  wire [1727:0]   gate_asm_reg;
  wire [13:0]     gold_bg_reg;
  wire [13:0]     gate_bg_reg;
  wire            gold_c_recv_reg;
  wire            gate_c_recv_reg;
  wire            gold_c_sent_reg;
  wire            gate_c_sent_reg;
  wire            gold_done_reg;
  wire            gate_done_reg;
  wire [8:0]      gold_dst_reg;
  wire [8:0]      gate_dst_reg;
  wire            gold_full_reg;
  wire            gate_full_reg;
  wire [13:0]     gold_g_reg;
  wire [13:0]     gate_g_reg;
  wire [447:0]    gold_gl_reg;
  wire [447:0]    gate_gl_reg;
  wire            gold_head_issued_reg;
  wire            gate_head_issued_reg;
  wire            gold_is_4k_reg;
  wire            gate_is_4k_reg;
  wire            gold_job_reg;
  wire            gate_job_reg;
  wire [1:0]      gold_logn_reg;
  wire [1:0]      gate_logn_reg;
  wire [13:0]     gold_mask_reg;
  wire [13:0]     gate_mask_reg;
  wire [4:0]      gold_mi_reg;
  wire [4:0]      gate_mi_reg;
  wire            gold_other_ack_reg;
  wire            gate_other_ack_reg;
  wire [35:0]     gold_p_reg;
  wire [35:0]     gate_p_reg;
  wire            gold_rd_finished_reg;
  wire            gate_rd_finished_reg;
  wire [4:0]      gold_rd_inflight_reg;
  wire [4:0]      gate_rd_inflight_reg;
  wire [2:0]      gold_rd_rig_reg;
  wire [2:0]      gate_rd_rig_reg;
  wire [9:0]      gold_rd_row_reg;
  wire [9:0]      gate_rd_row_reg;
  wire [3:0]      gold_resv_reg;
  wire [3:0]      gate_resv_reg;
  wire [2:0]      gold_ret_rig_reg;
  wire [2:0]      gate_ret_rig_reg;
  wire [2:0]      gold_rig_last_reg;
  wire [2:0]      gate_rig_last_reg;
  wire [9:0]      gold_rows_last_reg;
  wire [9:0]      gate_rows_last_reg;
  wire [2303:0]   gold_s1_data_reg;
  wire [2303:0]   gate_s1_data_reg;
  wire [6:0]      gold_s1_dest_reg;
  wire [6:0]      gate_s1_dest_reg;
  wire [63:0]     gold_s1_wraps_reg;
  wire [63:0]     gate_s1_wraps_reg;
  wire [223:0]    gold_s1_v_reg;
  wire [223:0]    gate_s1_v_reg;
  wire            gold_s1_valid_reg;
  wire            gate_s1_valid_reg;
  wire [2303:0]   gold_s2_data_reg;
  wire [2303:0]   gate_s2_data_reg;
  wire [6:0]      gold_s2_dest_reg;
  wire [6:0]      gate_s2_dest_reg;
  wire [223:0]    gold_s2_v_reg;
  wire [223:0]    gate_s2_v_reg;
  wire            gold_s2_valid_reg;
  wire            gate_s2_valid_reg;
  wire [2303:0]   gold_s3_data_reg;
  wire [2303:0]   gate_s3_data_reg;
  wire [6:0]      gold_s3_dest_reg;
  wire [6:0]      gate_s3_dest_reg;
  wire            gold_s3_valid_reg;
  wire            gate_s3_valid_reg;
  wire [2:0]      gold_slot_reg;
  wire [2:0]      gate_slot_reg;
  wire [9:0]      gold_slot_row_reg;
  wire [9:0]      gate_slot_row_reg;
  wire [2:0]      gold_slot_sel_reg;
  wire [2:0]      gate_slot_sel_reg;
  wire            gold_slot_valid_reg;
  wire            gate_slot_valid_reg;
  wire            gold_slot_write_reg;
  wire            gate_slot_write_reg;
  wire [8:0]      gold_src_reg;
  wire [8:0]      gate_src_reg;
  wire [1:0]      gold_state_reg;
  wire [1:0]      gate_state_reg;
  wire [9:0]      gold_wr_count_reg;
  wire [9:0]      gate_wr_count_reg;
  wire [2:0]      gold_wr_rig_reg;
  wire [2:0]      gate_wr_rig_reg;
  wire [2:0]      gold_queue_rd_ptr_reg;
  wire [2:0]      gate_queue_rd_ptr_reg;
  wire [2:0]      gold_queue_wr_ptr_reg;
  wire [2:0]      gate_queue_wr_ptr_reg;
  wire [3:0]      gold_queue_count_reg;
  wire [3:0]      gate_queue_count_reg;
  wire [3:0]      gold_queue_stored_reg;
  wire [3:0]      gate_queue_stored_reg;
  wire            gold_queue_head_valid_reg;
  wire            gate_queue_head_valid_reg;
  wire [2310:0]   gold_queue_rd_data;
  wire [2310:0]   gate_queue_rd_data;
  wire [2310:0]   gold_queue_mem_reg_0;
  wire [2310:0]   gate_queue_mem_reg_0;
  wire [2310:0]   gold_queue_mem_reg_1;
  wire [2310:0]   gate_queue_mem_reg_1;
  wire [2310:0]   gold_queue_mem_reg_2;
  wire [2310:0]   gate_queue_mem_reg_2;
  wire [2310:0]   gold_queue_mem_reg_3;
  wire [2310:0]   gate_queue_mem_reg_3;
  wire [2310:0]   gold_queue_mem_reg_4;
  wire [2310:0]   gate_queue_mem_reg_4;
  wire [2310:0]   gold_queue_mem_reg_5;
  wire [2310:0]   gate_queue_mem_reg_5;
  wire [2310:0]   gold_queue_mem_reg_6;
  wire [2310:0]   gate_queue_mem_reg_6;
  wire [2310:0]   gold_queue_mem_reg_7;
  wire [2310:0]   gate_queue_mem_reg_7;

  // Outputs
  wire          uop_ready_gold;
  wire          uop_ready_gate;
  wire          uop_done_gold;
  wire          uop_done_gate;
  wire          kill_ack_gold;
  wire          kill_ack_gate;
  wire          req_valid_gold;
  wire          req_valid_gate;
  wire          req_write_gold;
  wire          req_write_gate;
  wire          req_mode_gold;
  wire          req_mode_gate;
  wire          req_job_gold;
  wire          req_job_gate;
  wire [8:0]    req_lp_gold;
  wire [8:0]    req_lp_gate;
  wire [9:0]    req_row_gold;
  wire [9:0]    req_row_gate;
  wire [1:0]    req_logn_gold;
  wire [1:0]    req_logn_gate;
  wire [575:0]  req_wdata_gold;
  wire [575:0]  req_wdata_gate;
  wire          c_req_valid_gold;
  wire          c_req_valid_gate;
  wire [14:0]   c_req_addr_gold;
  wire [14:0]   c_req_addr_gate;

  auto_gold u_gold (
      .clk        (clk),
      .rst        (rst),
      .uop_valid  (uop_valid),
      .uop_ready  (uop_ready_gold),
      .uop        (uop),
      .uop_done   (uop_done_gold),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (kill_ack_gold),
      .req_valid  (req_valid_gold),
      .req_ready  (req_ready),
      .req_write  (req_write_gold),
      .req_mode   (req_mode_gold),
      .req_job    (req_job_gold),
      .req_lp     (req_lp_gold),
      .req_row    (req_row_gold),
      .req_logn   (req_logn_gold),
      .req_wdata  (req_wdata_gold),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .c_req_valid(c_req_valid_gold),
      .c_req_ready(c_req_ready),
      .c_req_addr (c_req_addr_gold),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data)
  );

  auto_gate u_gate (
      .clk        (clk),
      .rst        (rst),
      .uop_valid  (uop_valid),
      .uop_ready  (uop_ready_gate),
      .uop        (uop),
      .uop_done   (uop_done_gate),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (kill_ack_gate),
      .req_valid  (req_valid_gate),
      .req_ready  (req_ready),
      .req_write  (req_write_gate),
      .req_mode   (req_mode_gate),
      .req_job    (req_job_gate),
      .req_lp     (req_lp_gate),
      .req_row    (req_row_gate),
      .req_logn   (req_logn_gate),
      .req_wdata  (req_wdata_gate),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .c_req_valid(c_req_valid_gate),
      .c_req_ready(c_req_ready),
      .c_req_addr (c_req_addr_gate),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data)
  );

  // Reset first, from any state that both copies share
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;

  always @(*) begin
    if (init) begin
      assume (rst);
      assume (gold_ack_reg == gate_ack_reg);
      assume (gold_asm_reg == gate_asm_reg);
      assume (gold_bg_reg == gate_bg_reg);
      assume (gold_c_recv_reg == gate_c_recv_reg);
      assume (gold_c_sent_reg == gate_c_sent_reg);
      assume (gold_done_reg == gate_done_reg);
      assume (gold_dst_reg == gate_dst_reg);
      assume (gold_full_reg == gate_full_reg);
      assume (gold_g_reg == gate_g_reg);
      assume (gold_gl_reg == gate_gl_reg);
      assume (gold_head_issued_reg == gate_head_issued_reg);
      assume (gold_is_4k_reg == gate_is_4k_reg);
      assume (gold_job_reg == gate_job_reg);
      assume (gold_logn_reg == gate_logn_reg);
      assume (gold_mask_reg == gate_mask_reg);
      assume (gold_mi_reg == gate_mi_reg);
      assume (gold_other_ack_reg == gate_other_ack_reg);
      assume (gold_p_reg == gate_p_reg);
      assume (gold_rd_finished_reg == gate_rd_finished_reg);
      assume (gold_rd_inflight_reg == gate_rd_inflight_reg);
      assume (gold_rd_rig_reg == gate_rd_rig_reg);
      assume (gold_rd_row_reg == gate_rd_row_reg);
      assume (gold_resv_reg == gate_resv_reg);
      assume (gold_ret_rig_reg == gate_ret_rig_reg);
      assume (gold_rig_last_reg == gate_rig_last_reg);
      assume (gold_rows_last_reg == gate_rows_last_reg);
      assume (gold_s1_data_reg == gate_s1_data_reg);
      assume (gold_s1_dest_reg == gate_s1_dest_reg);
      assume (gold_s1_wraps_reg == gate_s1_wraps_reg);
      assume (gold_s1_v_reg == gate_s1_v_reg);
      assume (gold_s1_valid_reg == gate_s1_valid_reg);
      assume (gold_s2_data_reg == gate_s2_data_reg);
      assume (gold_s2_dest_reg == gate_s2_dest_reg);
      assume (gold_s2_v_reg == gate_s2_v_reg);
      assume (gold_s2_valid_reg == gate_s2_valid_reg);
      assume (gold_s3_data_reg == gate_s3_data_reg);
      assume (gold_s3_dest_reg == gate_s3_dest_reg);
      assume (gold_s3_valid_reg == gate_s3_valid_reg);
      assume (gold_slot_reg == gate_slot_reg);
      assume (gold_slot_row_reg == gate_slot_row_reg);
      assume (gold_slot_sel_reg == gate_slot_sel_reg);
      assume (gold_slot_valid_reg == gate_slot_valid_reg);
      assume (gold_slot_write_reg == gate_slot_write_reg);
      assume (gold_src_reg == gate_src_reg);
      assume (gold_state_reg == gate_state_reg);
      assume (gold_wr_count_reg == gate_wr_count_reg);
      assume (gold_wr_rig_reg == gate_wr_rig_reg);
      assume (gold_queue_rd_ptr_reg == gate_queue_rd_ptr_reg);
      assume (gold_queue_wr_ptr_reg == gate_queue_wr_ptr_reg);
      assume (gold_queue_count_reg == gate_queue_count_reg);
      assume (gold_queue_stored_reg == gate_queue_stored_reg);
      assume (gold_queue_head_valid_reg == gate_queue_head_valid_reg);
      assume (gold_queue_rd_data == gate_queue_rd_data);
      assume (gold_queue_mem_reg_0 == gate_queue_mem_reg_0);
      assume (gold_queue_mem_reg_1 == gate_queue_mem_reg_1);
      assume (gold_queue_mem_reg_2 == gate_queue_mem_reg_2);
      assume (gold_queue_mem_reg_3 == gate_queue_mem_reg_3);
      assume (gold_queue_mem_reg_4 == gate_queue_mem_reg_4);
      assume (gold_queue_mem_reg_5 == gate_queue_mem_reg_5);
      assume (gold_queue_mem_reg_6 == gate_queue_mem_reg_6);
      assume (gold_queue_mem_reg_7 == gate_queue_mem_reg_7);
    end

    assert (uop_ready_gold == uop_ready_gate);
    assert (uop_done_gold == uop_done_gate);
    assert (kill_ack_gold == kill_ack_gate);
    assert (req_valid_gold == req_valid_gate);
    assert (req_write_gold == req_write_gate);
    assert (req_mode_gold == req_mode_gate);
    assert (req_job_gold == req_job_gate);
    assert (req_lp_gold == req_lp_gate);
    assert (req_row_gold == req_row_gate);
    assert (req_logn_gold == req_logn_gate);
    assert (req_wdata_gold == req_wdata_gate);
    assert (c_req_valid_gold == c_req_valid_gate);
    assert (c_req_addr_gold == c_req_addr_gate);
    assert (gold_ack_reg == gate_ack_reg);
    assert (gold_asm_reg == gate_asm_reg);
    assert (gold_bg_reg == gate_bg_reg);
    assert (gold_c_recv_reg == gate_c_recv_reg || gold_state_reg == ST_IDLE);
    assert (gold_c_sent_reg == gate_c_sent_reg);
    assert (gold_done_reg == gate_done_reg);
    assert (gold_dst_reg == gate_dst_reg);
    assert (gold_full_reg == gate_full_reg);
    assert (gold_g_reg == gate_g_reg);
    assert (gold_gl_reg == gate_gl_reg);
    assert (gold_head_issued_reg == gate_head_issued_reg);
    assert (gold_is_4k_reg == gate_is_4k_reg);
    assert (gold_job_reg == gate_job_reg);
    assert (gold_logn_reg == gate_logn_reg);
    assert (gold_mask_reg == gate_mask_reg);
    assert (gold_mi_reg == gate_mi_reg);
    assert (gold_other_ack_reg == gate_other_ack_reg);
    assert (gold_p_reg == gate_p_reg);
    assert (gold_rd_finished_reg == gate_rd_finished_reg);
    assert (gold_rd_inflight_reg == gate_rd_inflight_reg);
    assert (gold_rd_rig_reg == gate_rd_rig_reg);
    assert (gold_rd_row_reg == gate_rd_row_reg);
    assert (gold_resv_reg == gate_resv_reg);
    assert (gold_ret_rig_reg == gate_ret_rig_reg);
    assert (gold_rig_last_reg == gate_rig_last_reg);
    assert (gold_rows_last_reg == gate_rows_last_reg);
    assert (gold_s1_data_reg == gate_s1_data_reg);
    assert (gold_s1_dest_reg == gate_s1_dest_reg);
    assert (gold_s1_wraps_reg == gate_s1_wraps_reg);
    assert (gold_s1_v_reg == gate_s1_v_reg);
    assert (gold_s1_valid_reg == gate_s1_valid_reg);
    assert (gold_s2_data_reg == gate_s2_data_reg);
    assert (gold_s2_dest_reg == gate_s2_dest_reg);
    assert (gold_s2_v_reg == gate_s2_v_reg);
    assert (gold_s2_valid_reg == gate_s2_valid_reg);
    assert (gold_s3_data_reg == gate_s3_data_reg);
    assert (gold_s3_dest_reg == gate_s3_dest_reg);
    assert (gold_s3_valid_reg == gate_s3_valid_reg);
    assert (gold_slot_reg == gate_slot_reg);
    assert (gold_slot_row_reg == gate_slot_row_reg);
    assert (gold_slot_sel_reg == gate_slot_sel_reg);
    assert (gold_slot_valid_reg == gate_slot_valid_reg);
    assert (gold_slot_write_reg == gate_slot_write_reg);
    assert (gold_src_reg == gate_src_reg);
    assert (gold_state_reg == gate_state_reg);
    assert (gold_wr_count_reg == gate_wr_count_reg);
    assert (gold_wr_rig_reg == gate_wr_rig_reg);
    assert (gold_queue_rd_ptr_reg == gate_queue_rd_ptr_reg);
    assert (gold_queue_wr_ptr_reg == gate_queue_wr_ptr_reg);
    assert (gold_queue_count_reg == gate_queue_count_reg);
    assert (gold_queue_stored_reg == gate_queue_stored_reg);
    assert (gold_queue_head_valid_reg == gate_queue_head_valid_reg);
    assert (gold_queue_rd_data == gate_queue_rd_data);
    assert (gold_queue_mem_reg_0 == gate_queue_mem_reg_0);
    assert (gold_queue_mem_reg_1 == gate_queue_mem_reg_1);
    assert (gold_queue_mem_reg_2 == gate_queue_mem_reg_2);
    assert (gold_queue_mem_reg_3 == gate_queue_mem_reg_3);
    assert (gold_queue_mem_reg_4 == gate_queue_mem_reg_4);
    assert (gold_queue_mem_reg_5 == gate_queue_mem_reg_5);
    assert (gold_queue_mem_reg_6 == gate_queue_mem_reg_6);
    assert (gold_queue_mem_reg_7 == gate_queue_mem_reg_7);
  end

endmodule
