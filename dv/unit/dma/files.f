+incdir+rtl/include
rtl/common/bxm_fifo.v
rtl/common/bxm_fifo_ram.v
rtl/common/bxm_ram_sp.v
rtl/common/bxm_ram_tp.v
rtl/common/bxm_crc32c_step.v
rtl/common/bxm_crc32c_shift.v
rtl/dma/bxm_dma_split.v
rtl/dma/bxm_dma_rob.v
rtl/dma/bxm_dma_pool.v
rtl/dma/bxm_dma_ingest.v
rtl/dma/bxm_dma_wr.v
rtl/dma/bxm_dma.v
dv/tb/bxm_axi_mem.sv
dv/sva/bxm_axi4_checker.sv
dv/sva/bxm_dma_sva.sv
dv/sva/bxm_fifo_ram_sva.sv
dv/unit/dma/tb_dma.sv
