[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I include gold_fifo.v gold_ram.v gold_sign.v gold_net.v gold.v --top bxm_auto -G LANES=16 -G LOGN_MAX=13
hierarchy -top bxm_auto
proc
memory_map
flatten
rename bxm_auto auto_gold
design -stash gold
read_slang -U SYNTHESIS -I include gate_fifo.v gate_ram.v gate_sign.v gate_net.v gate.v --top bxm_auto -G LANES=16 -G LOGN_MAX=13
hierarchy -top bxm_auto
proc
memory_map
flatten
rename bxm_auto auto_gate
design -stash gate
read_verilog -formal miter.sv
design -copy-from gold -as auto_gold auto_gold
design -copy-from gate -as auto_gate auto_gate
prep -top miter
flatten
connect -set gold_ack_reg u_gold.ack_reg
connect -set gate_ack_reg u_gate.ack_reg
connect -set gold_asm_reg u_gold.asm_reg
connect -set gate_asm_reg u_gate.asm_reg
connect -set gold_bg_reg u_gold.bg_reg
connect -set gate_bg_reg u_gate.bg_reg
connect -set gold_c_recv_reg u_gold.c_recv_reg
connect -set gate_c_recv_reg u_gate.c_recv_reg
connect -set gold_c_sent_reg u_gold.c_sent_reg
connect -set gate_c_sent_reg u_gate.c_sent_reg
connect -set gold_done_reg u_gold.done_reg
connect -set gate_done_reg u_gate.done_reg
connect -set gold_dst_reg u_gold.dst_reg
connect -set gate_dst_reg u_gate.dst_reg
connect -set gold_full_reg u_gold.full_reg
connect -set gate_full_reg u_gate.full_reg
connect -set gold_g_reg u_gold.g_reg
connect -set gate_g_reg u_gate.g_reg
connect -set gold_gl_reg u_gold.gl_reg
connect -set gate_gl_reg u_gate.gl_reg
connect -set gold_head_issued_reg u_gold.head_issued_reg
connect -set gate_head_issued_reg u_gate.head_issued_reg
connect -set gold_is_4k_reg u_gold.is_4k_reg
connect -set gate_is_4k_reg u_gate.is_4k_reg
connect -set gold_job_reg u_gold.job_reg
connect -set gate_job_reg u_gate.job_reg
connect -set gold_logn_reg u_gold.logn_reg
connect -set gate_logn_reg u_gate.logn_reg
connect -set gold_mask_reg u_gold.mask_reg
connect -set gate_mask_reg u_gate.mask_reg
connect -set gold_mi_reg u_gold.mi_reg
connect -set gate_mi_reg u_gate.mi_reg
connect -set gold_other_ack_reg u_gold.other_ack_reg
connect -set gate_other_ack_reg u_gate.other_ack_reg
connect -set gold_p_reg u_gold.p_reg
connect -set gate_p_reg u_gate.p_reg
connect -set gold_rd_finished_reg u_gold.rd_finished_reg
connect -set gate_rd_finished_reg u_gate.rd_finished_reg
connect -set gold_rd_inflight_reg u_gold.rd_inflight_reg
connect -set gate_rd_inflight_reg u_gate.rd_inflight_reg
connect -set gold_rd_rig_reg u_gold.rd_rig_reg
connect -set gate_rd_rig_reg u_gate.rd_rig_reg
connect -set gold_rd_row_reg u_gold.rd_row_reg
connect -set gate_rd_row_reg u_gate.rd_row_reg
connect -set gold_resv_reg u_gold.resv_reg
connect -set gate_resv_reg u_gate.resv_reg
connect -set gold_ret_rig_reg u_gold.ret_rig_reg
connect -set gate_ret_rig_reg u_gate.ret_rig_reg
connect -set gold_rig_last_reg u_gold.rig_last_reg
connect -set gate_rig_last_reg u_gate.rig_last_reg
connect -set gold_rows_last_reg u_gold.rows_last_reg
connect -set gate_rows_last_reg u_gate.rows_last_reg
connect -set gold_s1_data_reg u_gold.group_reg
connect -set gate_s1_data_reg u_gate.group_reg
connect -set gold_s1_wraps_reg u_gold.wraps_reg
connect -set gate_s1_wraps_reg u_gate.wraps_reg
connect -set gold_s1_dest_reg u_gold.s1_dest_reg
connect -set gate_s1_dest_reg u_gate.s1_dest_reg
connect -set gold_s1_v_reg u_gold.s1_v_reg
connect -set gate_s1_v_reg u_gate.s1_v_reg
connect -set gold_s1_valid_reg u_gold.s1_valid_reg
connect -set gate_s1_valid_reg u_gate.s1_valid_reg
connect -set gold_s2_data_reg[1151:0] u_gold.g_sign[0].u_sign.data_reg
connect -set gold_s2_data_reg[2303:1152] u_gold.g_sign[1].u_sign.data_reg
connect -set gate_s2_data_reg[1151:0] u_gate.g_sign[0].u_sign.data_reg
connect -set gate_s2_data_reg[2303:1152] u_gate.g_sign[1].u_sign.data_reg
connect -set gold_s2_dest_reg u_gold.s2_dest_reg
connect -set gate_s2_dest_reg u_gate.s2_dest_reg
connect -set gold_s2_v_reg u_gold.s2_v_reg
connect -set gate_s2_v_reg u_gate.s2_v_reg
connect -set gold_s2_valid_reg u_gold.s2_valid_reg
connect -set gate_s2_valid_reg u_gate.s2_valid_reg
connect -set gold_s3_data_reg[575:0] u_gold.g_net[0].u_net.out_reg
connect -set gold_s3_data_reg[1151:576] u_gold.g_net[1].u_net.out_reg
connect -set gold_s3_data_reg[1727:1152] u_gold.g_net[2].u_net.out_reg
connect -set gold_s3_data_reg[2303:1728] u_gold.g_net[3].u_net.out_reg
connect -set gate_s3_data_reg[575:0] u_gate.g_net[0].u_net.out_reg
connect -set gate_s3_data_reg[1151:576] u_gate.g_net[1].u_net.out_reg
connect -set gate_s3_data_reg[1727:1152] u_gate.g_net[2].u_net.out_reg
connect -set gate_s3_data_reg[2303:1728] u_gate.g_net[3].u_net.out_reg
connect -set gold_s3_dest_reg u_gold.s3_dest_reg
connect -set gate_s3_dest_reg u_gate.s3_dest_reg
connect -set gold_s3_valid_reg u_gold.s3_valid_reg
connect -set gate_s3_valid_reg u_gate.s3_valid_reg
connect -set gold_slot_reg u_gold.slot_reg
connect -set gate_slot_reg u_gate.slot_reg
connect -set gold_slot_row_reg u_gold.slot_row_reg
connect -set gate_slot_row_reg u_gate.slot_row_reg
connect -set gold_slot_sel_reg u_gold.slot_sel_reg
connect -set gate_slot_sel_reg u_gate.slot_sel_reg
connect -set gold_slot_valid_reg u_gold.slot_valid_reg
connect -set gate_slot_valid_reg u_gate.slot_valid_reg
connect -set gold_slot_write_reg u_gold.slot_write_reg
connect -set gate_slot_write_reg u_gate.slot_write_reg
connect -set gold_src_reg u_gold.src_reg
connect -set gate_src_reg u_gate.src_reg
connect -set gold_state_reg u_gold.state_reg
connect -set gate_state_reg u_gate.state_reg
connect -set gold_wr_count_reg u_gold.wr_count_reg
connect -set gate_wr_count_reg u_gate.wr_count_reg
connect -set gold_wr_rig_reg u_gold.wr_rig_reg
connect -set gate_wr_rig_reg u_gate.wr_rig_reg
connect -set gold_queue_rd_ptr_reg u_gold.u_out_queue.rd_ptr_reg
connect -set gate_queue_rd_ptr_reg u_gate.u_out_queue.rd_ptr_reg
connect -set gold_queue_wr_ptr_reg u_gold.u_out_queue.wr_ptr_reg
connect -set gate_queue_wr_ptr_reg u_gate.u_out_queue.wr_ptr_reg
connect -set gold_queue_count_reg u_gold.u_out_queue.count_reg
connect -set gate_queue_count_reg u_gate.u_out_queue.count_reg
connect -set gold_queue_stored_reg u_gold.u_out_queue.stored_reg
connect -set gate_queue_stored_reg u_gate.u_out_queue.stored_reg
connect -set gold_queue_head_valid_reg u_gold.u_out_queue.head_valid_reg
connect -set gate_queue_head_valid_reg u_gate.u_out_queue.head_valid_reg
connect -set gold_queue_rd_data u_gold.u_out_queue.u_ram.rd_data
connect -set gate_queue_rd_data u_gate.u_out_queue.u_ram.rd_data
connect -set gold_queue_mem_reg_0 u_gold.u_out_queue.u_ram.mem_reg[0]
connect -set gate_queue_mem_reg_0 u_gate.u_out_queue.u_ram.mem_reg[0]
connect -set gold_queue_mem_reg_1 u_gold.u_out_queue.u_ram.mem_reg[1]
connect -set gate_queue_mem_reg_1 u_gate.u_out_queue.u_ram.mem_reg[1]
connect -set gold_queue_mem_reg_2 u_gold.u_out_queue.u_ram.mem_reg[2]
connect -set gate_queue_mem_reg_2 u_gate.u_out_queue.u_ram.mem_reg[2]
connect -set gold_queue_mem_reg_3 u_gold.u_out_queue.u_ram.mem_reg[3]
connect -set gate_queue_mem_reg_3 u_gate.u_out_queue.u_ram.mem_reg[3]
connect -set gold_queue_mem_reg_4 u_gold.u_out_queue.u_ram.mem_reg[4]
connect -set gate_queue_mem_reg_4 u_gate.u_out_queue.u_ram.mem_reg[4]
connect -set gold_queue_mem_reg_5 u_gold.u_out_queue.u_ram.mem_reg[5]
connect -set gate_queue_mem_reg_5 u_gate.u_out_queue.u_ram.mem_reg[5]
connect -set gold_queue_mem_reg_6 u_gold.u_out_queue.u_ram.mem_reg[6]
connect -set gate_queue_mem_reg_6 u_gate.u_out_queue.u_ram.mem_reg[6]
connect -set gold_queue_mem_reg_7 u_gold.u_out_queue.u_ram.mem_reg[7]
connect -set gate_queue_mem_reg_7 u_gate.u_out_queue.u_ram.mem_reg[7]
setundef -zero

[files]
include gold/rtl/include
gold.v gold/rtl/auto/bxm_auto.v
gold_sign.v gold/rtl/auto/bxm_auto_sign.v
gold_net.v gold/rtl/auto/bxm_auto_net.v
gold_fifo.v gold/rtl/common/bxm_fifo_ram.v
gold_ram.v gold/rtl/common/bxm_ram_tp.v
gate.v gate/rtl/auto/bxm_auto.v
gate_sign.v gate/rtl/auto/bxm_auto_sign.v
gate_net.v gate/rtl/auto/bxm_auto_net.v
gate_fifo.v gate/rtl/common/bxm_fifo_ram.v
gate_ram.v gate/rtl/common/bxm_ram_tp.v
miter.sv gold/dv/mutants/proofs/M24/auto_miter.sv
