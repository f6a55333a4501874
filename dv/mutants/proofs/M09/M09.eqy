[gold]
read_slang -I gold/rtl/include gold/rtl/check/bxm_check_job.v --top bxm_check_job -G AXI_DW=256 -G LMAX=4
prep -top bxm_check_job
memory_map
opt_clean

[gate]
read_slang -I gate/rtl/include gate/rtl/check/bxm_check_job.v --top bxm_check_job -G AXI_DW=256 -G LMAX=4
prep -top bxm_check_job
memory_map
opt_clean

[strategy sat]
use sat
depth 5
