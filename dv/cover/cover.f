fnp_cover_decode.sv
fnp_cover_scoreboard.sv
fnp_cover_issue.sv
fnp_cover_dnet.sv
fnp_cover_rnet.sv
fnp_cover_acc.sv
fnp_cover_vpu.sv
fnp_cover_quant.sv
fnp_cover_axi.sv
fnp_cover_landing.sv
fnp_cover_top.sv
fnp_cover_bind.sv
