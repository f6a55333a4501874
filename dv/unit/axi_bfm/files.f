dv/tb/bxm_axi_mem.sv
dv/tb/bxm_axil_master.sv
dv/sva/bxm_axi4_checker.sv
dv/sva/bxm_axil_checker.sv
dv/unit/axi_bfm/tb_axi_bfm.sv
