+incdir+rtl/include
rtl/common/bxm_fifo.v
rtl/common/bxm_fifo_ram.v
rtl/common/bxm_ram_tp.v
rtl/common/bxm_mul.v
rtl/common/bxm_barrett.v
rtl/mmul/bxm_mmul_lane.v
rtl/mmul/bxm_mmul.v
rtl/mmul/bxm_mmul_group.v
dv/sva/bxm_uop_port_sva.sv
dv/sva/bxm_mmul_sva.sv
dv/sva/bxm_fifo_ram_sva.sv
dv/unit/common/bxm_unit_resp.sv
dv/unit/mmul/tb_mmul.sv
