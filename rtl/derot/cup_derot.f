rtl/derot/cup_derot_cordic_pkg.sv
rtl/derot/cup_derot_cordic.sv
rtl/derot/cup_derot.sv
