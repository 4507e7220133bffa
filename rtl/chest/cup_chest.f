rtl/chest/cup_chest_tables_pkg.sv
rtl/chest/cup_chest_shift_pkg.sv
rtl/chest/cup_chest_pkg.sv
rtl/chest/cup_chest_cordic.sv
rtl/chest/cup_chest_sums.sv
rtl/chest/cup_chest_norm.sv
rtl/chest/cup_chest_fscale.sv
rtl/chest/cup_chest_coef.sv
rtl/chest/cup_chest_wr.sv
rtl/chest/cup_chest_wrap.sv
rtl/chest/cup_chest_pilot.sv
rtl/chest/cup_chest_pre.sv
rtl/chest/cup_chest_slope.sv
rtl/chest/cup_chest_fir.sv
rtl/chest/cup_chest_pass.sv
rtl/chest/cup_chest.sv
