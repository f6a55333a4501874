+incdir+rtl/include
rtl/common/bxm_mul.v
rtl/common/bxm_barrett.v
rtl/common/bxm_mulred.v
rtl/common/bxm_modadd.v
rtl/common/bxm_modsub.v
dv/unit/barrett/tb_barrett_arm.sv
dv/unit/barrett/tb_barrett.sv
