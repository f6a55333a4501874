+incdir+rtl/include
rtl/common/bxm_ram_sp.v
rtl/common/bxm_secded_enc.v
rtl/common/bxm_secded_dec.v
rtl/spad/bxm_spad_arb.v
rtl/spad/bxm_spad_scrub.v
rtl/spad/bxm_spad_rotate.v
rtl/spad/bxm_spad.v
rtl/common/bxm_crc32c_step.v
rtl/common/bxm_fifo.v
rtl/regs/bxm_regs_const.v
rtl/regs/bxm_regs_load.v
rtl/regs/bxm_regs.v
dv/sva/bxm_spad_sva.sv
dv/sva/bxm_regs_sva.sv
dv/unit/spad/tb_spad.sv
