rtl/pkg/cup_pkg.sv
-f rtl/select/cup_select.f
dv/select/tb_select.sv
