+incdir+rtl/include
rtl/common/bxm_ram_sp.v
rtl/common/bxm_ram_tp.v
rtl/common/bxm_mul.v
rtl/common/bxm_barrett.v
rtl/common/bxm_mulred.v
rtl/common/bxm_modadd.v
rtl/common/bxm_modsub.v
rtl/ntt/bxm_ntt_bfly.v
rtl/ntt/bxm_ntt_const.v
rtl/ntt/bxm_ntt_table.v
rtl/ntt/bxm_ntt_twiddle.v
rtl/ntt/bxm_ntt_buffer.v
rtl/ntt/bxm_ntt_lanes.v
rtl/ntt/bxm_ntt_port.v
rtl/ntt/bxm_ntt_compute.v
rtl/ntt/bxm_ntt.v
dv/sva/bxm_uop_port_sva.sv
dv/sva/bxm_ntt_sva.sv
dv/unit/common/bxm_unit_resp.sv
dv/unit/ntt/tb_ntt.sv
