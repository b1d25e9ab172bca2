fnp_fp32_add.sv
fnp_rnet_delay.sv
fnp_rnet_stage.sv
fnp_rnet_pair.sv
fnp_rnet.sv
