+incdir+rtl/include
rtl/check/bxm_check_job.v
rtl/check/bxm_check.v
dv/sva/bxm_check_sva.sv
dv/unit/check/tb_check.sv
