rtl/acq/cup_acq_pkg.sv
rtl/acq/cup_acq_delay.sv
rtl/acq/cup_acq_corr.sv
rtl/acq/cup_acq_plateau.sv
rtl/acq/cup_acq_disc.sv
rtl/acq/cup_acq_cir.sv
rtl/acq/cup_acq_cordic.sv
rtl/acq/cup_acq_div.sv
rtl/acq/cup_acq.sv
