rtl/eq/cup_eq_pkg.sv
rtl/eq/cup_eq_recip_seed.sv
rtl/eq/cup_eq_llr_table.sv
rtl/eq/cup_eq_delay.sv
rtl/eq/cup_eq_recip.sv
rtl/eq/cup_eq_scale.sv
rtl/eq/cup_eq_llr_dim.sv
rtl/eq/cup_eq.sv
