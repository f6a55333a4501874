[gold]
read_slang -I gold/rtl/include gold/rtl/ntt/bxm_ntt.v gold/rtl/ntt/bxm_ntt_buffer.v gold/rtl/ntt/bxm_ntt_const.v gold/rtl/ntt/bxm_ntt_table.v gold/rtl/ntt/bxm_ntt_twiddle.v gold/rtl/ntt/bxm_ntt_lanes.v gold/rtl/ntt/bxm_ntt_bfly.v gold/rtl/common/bxm_ram_sp.v gold/rtl/common/bxm_mul.v gold/rtl/common/bxm_barrett.v gold/rtl/common/bxm_mulred.v gold/rtl/common/bxm_modadd.v gold/rtl/common/bxm_modsub.v --top bxm_ntt -G LANES=16 -G LOGN_MAX=13
prep -top bxm_ntt
memory_map
opt_clean

[gate]
read_slang -I gate/rtl/include gate/rtl/ntt/bxm_ntt.v gate/rtl/ntt/bxm_ntt_buffer.v gate/rtl/ntt/bxm_ntt_const.v gate/rtl/ntt/bxm_ntt_table.v gate/rtl/ntt/bxm_ntt_twiddle.v gate/rtl/ntt/bxm_ntt_lanes.v gate/rtl/ntt/bxm_ntt_bfly.v gate/rtl/common/bxm_ram_sp.v gate/rtl/common/bxm_mul.v gate/rtl/common/bxm_barrett.v gate/rtl/common/bxm_mulred.v gate/rtl/common/bxm_modadd.v gate/rtl/common/bxm_modsub.v --top bxm_ntt -G LANES=16 -G LOGN_MAX=13
prep -top bxm_ntt
memory_map
opt_clean

[strategy sat]
use sat
depth 5
