[options]
mode prove

[engines]
abc pdr

[script]
read_slang fnp_cycles_since_reset.sv fnp_fifo.sv fnp_fifo_formal.sv
prep -top fnp_fifo_formal

[files]
../../../rtl/common/fnp_cycles_since_reset.sv
../../../rtl/common/fnp_fifo.sv
fnp_fifo_formal.sv
