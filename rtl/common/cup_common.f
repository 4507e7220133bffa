rtl/common/cup_div.sv
