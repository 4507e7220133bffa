rtl/pkg/cup_pkg.sv
-f rtl/eq/cup_eq.f
dv/eq/tb_eq.sv
