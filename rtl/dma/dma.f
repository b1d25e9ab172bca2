fnp_dma_pkg.sv
fnp_dma_walk.sv
fnp_dma_row_queue.sv
fnp_dma_split.sv
fnp_dma_read.sv
fnp_dma_load_align.sv
fnp_dma_umem_read.sv
fnp_dma_store_align.sv
fnp_dma_write.sv
fnp_dma.sv
