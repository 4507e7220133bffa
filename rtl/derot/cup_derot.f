rtl/derot/cup_derot.sv
