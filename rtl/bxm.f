+incdir+rtl/include
rtl/auto/bxm_auto.v
rtl/auto/bxm_auto_net.v
rtl/auto/bxm_auto_sign.v
rtl/bconv/bxm_bconv.v
rtl/bconv/bxm_bconv_const.v
rtl/bconv/bxm_bconv_io.v
rtl/bconv/bxm_bconv_lane.v
rtl/bconv/bxm_bconv_slice.v
rtl/bconv/bxm_slot_loader.v
rtl/bconv/bxm_uop_control.v
rtl/check/bxm_check.v
rtl/check/bxm_check_job.v
rtl/cmd/bxm_cmd.v
rtl/cmd/bxm_cmd_check.v
rtl/cmd/bxm_cmd_ctl.v
rtl/cmd/bxm_cmd_decode.v
rtl/cmd/bxm_cmd_dispatch.v
rtl/cmd/bxm_cmd_fetch.v
rtl/cmd/bxm_cmd_ingest.v
rtl/cmd/bxm_cmd_issue.v
rtl/cmd/bxm_cmd_job.v
rtl/cmd/bxm_cmd_plan.v
rtl/cmd/bxm_cmd_prog.v
rtl/cmd/bxm_cmd_queue.v
rtl/cmd/bxm_cmd_reject.v
rtl/cmd/bxm_cmd_sb.v
rtl/cmd/bxm_cmd_set.v
rtl/cmd/bxm_cmd_wb.v
rtl/common/bxm_barrett.v
rtl/common/bxm_crc32c_shift.v
rtl/common/bxm_crc32c_step.v
rtl/common/bxm_fifo.v
rtl/common/bxm_fifo_ram.v
rtl/common/bxm_modadd.v
rtl/common/bxm_modsub.v
rtl/common/bxm_mul.v
rtl/common/bxm_mulred.v
rtl/common/bxm_ram_sp.v
rtl/common/bxm_ram_tp.v
rtl/common/bxm_secded_dec.v
rtl/common/bxm_secded_enc.v
rtl/dma/bxm_dma.v
rtl/dma/bxm_dma_ingest.v
rtl/dma/bxm_dma_pool.v
rtl/dma/bxm_dma_rob.v
rtl/dma/bxm_dma_split.v
rtl/dma/bxm_dma_wr.v
rtl/ksw/bxm_ksw.v
rtl/ksw/bxm_ksw_lane.v
rtl/ksw/bxm_ksw_stream.v
rtl/mmul/bxm_mmul.v
rtl/mmul/bxm_mmul_group.v
rtl/mmul/bxm_mmul_lane.v
rtl/ntt/bxm_ntt.v
rtl/ntt/bxm_ntt_bfly.v
rtl/ntt/bxm_ntt_buffer.v
rtl/ntt/bxm_ntt_compute.v
rtl/ntt/bxm_ntt_const.v
rtl/ntt/bxm_ntt_lanes.v
rtl/ntt/bxm_ntt_port.v
rtl/ntt/bxm_ntt_table.v
rtl/ntt/bxm_ntt_twiddle.v
rtl/regs/bxm_regs.v
rtl/regs/bxm_regs_const.v
rtl/regs/bxm_regs_load.v
rtl/sksc/bxm_sksc.v
rtl/sksc/bxm_sksc_group.v
rtl/sksc/bxm_sksc_const.v
rtl/sksc/bxm_sksc_slice.v
rtl/spad/bxm_spad.v
rtl/spad/bxm_spad_arb.v
rtl/spad/bxm_spad_rotate.v
rtl/spad/bxm_spad_scrub.v
rtl/top/bxm_top.v
