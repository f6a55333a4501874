+incdir+rtl/include
rtl/common/bxm_fifo.v
rtl/common/bxm_fifo_ram.v
rtl/common/bxm_ram_tp.v
rtl/common/bxm_ram_sp.v
rtl/common/bxm_mul.v
rtl/common/bxm_barrett.v
rtl/common/bxm_mulred.v
rtl/common/bxm_modadd.v
rtl/common/bxm_modsub.v
rtl/ksw/bxm_ksw_lane.v
rtl/ksw/bxm_ksw_stream.v
rtl/ksw/bxm_ksw.v
dv/sva/bxm_uop_port_sva.sv
dv/sva/bxm_ksw_sva.sv
dv/sva/bxm_fifo_ram_sva.sv
dv/unit/common/bxm_unit_resp.sv
dv/unit/ksw/tb_ksw.sv
