+incdir+rtl/include
rtl/common/bxm_fifo.v
rtl/common/bxm_fifo_ram.v
rtl/common/bxm_ram_tp.v
rtl/auto/bxm_auto.v
rtl/auto/bxm_auto_net.v
rtl/auto/bxm_auto_sign.v
dv/sva/bxm_uop_port_sva.sv
dv/sva/bxm_auto_sva.sv
dv/sva/bxm_fifo_ram_sva.sv
dv/unit/common/bxm_unit_resp.sv
dv/unit/auto/tb_auto.sv
