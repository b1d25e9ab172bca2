fnp_csr.sv
