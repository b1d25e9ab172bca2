-F ../../rtl/common/common.f
-F ../../rtl/cmd/cmd.f
