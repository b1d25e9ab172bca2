-F ../../rtl/common/common.f
-F ../../rtl/ce/ce.f
tb_fnp_mac.sv
