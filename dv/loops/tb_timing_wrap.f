rtl/pkg/cup_pkg.sv
rtl/chest/cup_chest_wrap.sv
dv/loops/tb_timing_wrap.sv
