-F ../../rtl/common/common.f
-F ../../rtl/dma/dma.f
tb_dma_axi_mem.sv
tb_dma_umem.sv
tb_fnp_dma.sv
formal/fnp_dma_read_check.sv
formal/fnp_dma_read_bind.sv
