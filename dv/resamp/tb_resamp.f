rtl/pkg/cup_pkg.sv
-f rtl/resamp/cup_resamp.f
dv/resamp/tb_resamp.sv
