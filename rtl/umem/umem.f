fnp_umem_pkg.sv
fnp_umem_queue.sv
fnp_umem_bank.sv
fnp_umem_port.sv
fnp_umem_fetch_gen.sv
fnp_umem.sv
