rtl/resamp/cup_resamp_farrow_pkg.sv
rtl/resamp/cup_resamp_pkg.sv
rtl/resamp/cup_resamp_add64.sv
rtl/resamp/cup_resamp_farrow.sv
rtl/resamp/cup_resamp_anchor_div.sv
rtl/resamp/cup_resamp_predict.sv
rtl/resamp/cup_resamp_break.sv
rtl/resamp/cup_resamp.sv
