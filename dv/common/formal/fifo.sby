[options]
mode prove

[engines]
abc pdr

[script]
read_slang fnp_fifo.sv fnp_fifo_formal.sv
prep -top fnp_fifo_formal

[files]
../../../rtl/common/fnp_fifo.sv
fnp_fifo_formal.sv
