// Read-return checker in every fnp_dma_read
bind fnp_dma_read fnp_dma_read_check u_read_check (.*);
