+incdir+rtl/include
rtl/cmd/bxm_cmd_queue.v
rtl/cmd/bxm_cmd_set.v
rtl/cmd/bxm_cmd_sb.v
rtl/cmd/bxm_cmd_fetch.v
rtl/cmd/bxm_cmd_decode.v
rtl/cmd/bxm_cmd_check.v
rtl/cmd/bxm_cmd_reject.v
rtl/cmd/bxm_cmd_dispatch.v
rtl/cmd/bxm_cmd_wb.v
rtl/cmd/bxm_cmd_job.v
rtl/cmd/bxm_cmd_plan.v
rtl/cmd/bxm_cmd_prog.v
rtl/cmd/bxm_cmd_ingest.v
rtl/cmd/bxm_cmd_issue.v
rtl/cmd/bxm_cmd_ctl.v
rtl/cmd/bxm_cmd.v
dv/sva/bxm_cmd_sva.sv
dv/sva/bxm_cmd_cpl_sva.sv
dv/unit/cmd/tb_cmd.sv
