[options]
mode prove

[engines]
abc pdr

[script]
read_slang fnp_rr_arb.sv fnp_rr_arb_formal.sv
prep -top fnp_rr_arb_formal

[files]
../../../rtl/common/fnp_rr_arb.sv
fnp_rr_arb_formal.sv
