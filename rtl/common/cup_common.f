rtl/common/cup_div.sv
rtl/common/cup_add.sv
