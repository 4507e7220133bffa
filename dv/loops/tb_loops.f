rtl/pkg/cup_pkg.sv
-f rtl/loops/cup_loops.f
dv/loops/tb_loops.sv
