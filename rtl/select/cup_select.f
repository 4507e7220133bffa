rtl/select/cup_select.sv
