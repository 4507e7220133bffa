rtl/common/cup_cordic_pkg.sv
rtl/common/cup_div.sv
rtl/common/cup_add.sv
rtl/common/cup_acc.sv
rtl/common/cup_mul_split.sv
rtl/common/cup_conj_mul.sv
rtl/common/cup_norm.sv
rtl/common/cup_sincos.sv
rtl/common/cup_slope_sum.sv
