rtl/resamp/cup_resamp_farrow_pkg.sv
rtl/resamp/cup_resamp_add64.sv
rtl/resamp/cup_resamp_farrow.sv
rtl/resamp/cup_resamp.sv
