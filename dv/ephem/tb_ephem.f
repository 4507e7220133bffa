rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
rtl/ephem/cup_ephem_mul.sv
rtl/ephem/cup_ephem_eval.sv
rtl/ephem/cup_ephem_ramp.sv
rtl/ephem/cup_ephem.sv
dv/ephem/tb_ephem.sv
