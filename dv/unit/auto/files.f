+incdir+rtl/include
rtl/common/bxm_fifo.v
rtl/auto/bxm_auto.v
dv/sva/bxm_auto_sva.sv
dv/unit/auto/tb_auto.sv
