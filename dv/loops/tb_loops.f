rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
-f rtl/loops/cup_loops.f
dv/loops/tb_loops.sv
