rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
dv/common_rtl/tb_common.sv
