[tasks]
safety
progress
cover

[options]
safety: mode prove
safety: depth 4
progress: mode prove
progress: depth 4
cover: mode cover
cover: depth 18

[engines]
safety: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices

[script]
safety: read_slang -U SYNTHESIS -I include bxm_cmd_fetch.v bxm_cmd_decode.v bxm_cmd_check.v bxm_cmd_reject.v bxm_cmd_queue.v bxm_cmd_ctl.v bxm_formal_cmd.sv --top bxm_formal_cmd
cover: read_slang -U SYNTHESIS -I include bxm_cmd_fetch.v bxm_cmd_decode.v bxm_cmd_check.v bxm_cmd_reject.v bxm_cmd_queue.v bxm_cmd_ctl.v bxm_formal_cmd.sv --top bxm_formal_cmd
progress: read_slang -D BXM_FORMAL_PROGRESS -U SYNTHESIS -I include bxm_cmd_fetch.v bxm_cmd_decode.v bxm_cmd_check.v bxm_cmd_reject.v bxm_cmd_queue.v bxm_cmd_ctl.v bxm_formal_cmd.sv --top bxm_formal_cmd
prep -top bxm_formal_cmd
flatten
memory_map
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
include rtl/include
rtl/cmd/bxm_cmd_fetch.v
rtl/cmd/bxm_cmd_decode.v
rtl/cmd/bxm_cmd_check.v
rtl/cmd/bxm_cmd_reject.v
rtl/cmd/bxm_cmd_queue.v
rtl/cmd/bxm_cmd_ctl.v
dv/formal/bxm_formal_cmd.sv
