-F ../../rtl/common/common.f
-F ../../rtl/rnet/rnet.f
tb_fnp_rnet.sv
