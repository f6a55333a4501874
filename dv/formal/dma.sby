[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS bxm_ram_tp.v bxm_dma_pool.v bxm_formal_dma.sv --top bxm_formal_dma --blackboxed-module bxm_ram_tp
hierarchy -top bxm_formal_dma
cutpoint -blackbox
prep -top bxm_formal_dma
flatten
memory_map
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
rtl/common/bxm_ram_tp.v
rtl/dma/bxm_dma_pool.v
dv/formal/bxm_formal_dma.sv
