[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS -I include bxm_spad_arb.v bxm_formal_spad.sv --top bxm_formal_spad
prep -top bxm_formal_spad
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
include rtl/include
rtl/spad/bxm_spad_arb.v
dv/formal/bxm_formal_spad.sv
