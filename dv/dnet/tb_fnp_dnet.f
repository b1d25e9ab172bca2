-F ../../rtl/common/common.f
-F ../../rtl/dnet/dnet.f
formal/fnp_dnet_route_check.sv
tb_fnp_dnet.sv
