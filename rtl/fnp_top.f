// Whole design. Written by make from the unit file lists that exist.
-F common/common.f
-F csr/csr.f
-F dma/dma.f
-F cmd/cmd.f
-F umem/umem.f
-F dnet/dnet.f
-F ce/ce.f
-F rnet/rnet.f
-F acc/acc.f
-F vpu/vpu.f
-F top/top.f
