+incdir+rtl/include
rtl/common/bxm_ram_sp.v
rtl/common/bxm_crc32c_step.v
rtl/common/bxm_fifo.v
rtl/regs/bxm_regs_const.v
rtl/regs/bxm_regs_load.v
rtl/regs/bxm_regs.v
dv/sva/bxm_regs_sva.sv
dv/unit/regs/tb_regs.sv
