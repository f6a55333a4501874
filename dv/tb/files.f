+incdir+rtl/include
dv/tb/bxm_axi_mem.sv
dv/tb/bxm_axil_master.sv
dv/sva/bxm_axi4_checker.sv
dv/sva/bxm_axil_checker.sv
dv/sva/bxm_cmd_cpl_sva.sv
dv/sva/bxm_dma_sva.sv
dv/sva/bxm_fifo_ram_sva.sv
dv/sva/bxm_uop_port_sva.sv
dv/sva/bxm_top_sva.sv
dv/sva/bxm_top_cover.sv
dv/tb/bxm_tb.sv
