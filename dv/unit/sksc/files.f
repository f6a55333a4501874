+incdir+rtl/include
rtl/common/bxm_mul.v
rtl/common/bxm_barrett.v
rtl/common/bxm_mulred.v
rtl/common/bxm_ram_sp.v
rtl/common/bxm_ram_tp.v
rtl/common/bxm_fifo_ram.v
rtl/bconv/bxm_bconv_lane.v
rtl/bconv/bxm_slot_loader.v
rtl/bconv/bxm_uop_control.v
rtl/bconv/bxm_bconv_io.v
rtl/sksc/bxm_sksc_const.v
rtl/sksc/bxm_sksc_slice.v
rtl/sksc/bxm_sksc_group.v
rtl/sksc/bxm_sksc.v
dv/sva/bxm_uop_port_sva.sv
dv/sva/bxm_conv_sva.sv
dv/sva/bxm_block_reset_sva.sv
dv/sva/bxm_sksc_const_sva.sv
dv/sva/bxm_sksc_sva.sv
dv/sva/bxm_fifo_ram_sva.sv
dv/unit/common/bxm_unit_resp.sv
dv/unit/sksc/tb_sksc.sv
