rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
dv/common_rtl/tb_mul_split_case.sv
dv/common_rtl/tb_mul_split.sv
