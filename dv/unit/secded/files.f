+incdir+rtl/include
rtl/common/bxm_secded_enc.v
rtl/common/bxm_secded_dec.v
dv/unit/secded/tb_secded.sv
