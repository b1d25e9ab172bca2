-F top.f
fnp_tb_burst_watch.sv
fnp_tb_vpu_watch.sv
fnp_tb_watch_bind.sv
