rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
-f rtl/eq/cup_eq.f
dv/eq/tb_eq.sv
