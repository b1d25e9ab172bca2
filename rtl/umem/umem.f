fnp_umem_pkg.sv
fnp_umem_queue.sv
fnp_umem_bank.sv
fnp_umem_assembly.sv
fnp_umem_read_port.sv
fnp_umem_write_buffer.sv
fnp_umem_write_port.sv
fnp_umem_fetch_gen.sv
fnp_umem.sv
