fnp_acc_wb.sv
fnp_acc_drain.sv
fnp_acc.sv
