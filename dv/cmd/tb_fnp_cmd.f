-F ../../rtl/common/common.f
-F ../../rtl/ce/ce.f
-F ../../rtl/cmd/cmd.f
tb_fnp_cmd.sv
