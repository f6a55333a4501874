[tasks]
bounds
cover

[options]
bounds: mode prove
bounds: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -I include bxm_cmd_queue.v bxm_cmd_reject.v bxm_cmd_ctl.v bxm_cmd_wb.v bxm_formal_cpl.sv --top bxm_formal_cpl
prep -top bxm_formal_cpl
flatten
memory_map
splitcells
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
include rtl/include
rtl/cmd/bxm_cmd_queue.v
rtl/cmd/bxm_cmd_reject.v
rtl/cmd/bxm_cmd_ctl.v
rtl/cmd/bxm_cmd_wb.v
dv/formal/bxm_formal_cpl.sv
