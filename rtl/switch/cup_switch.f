rtl/switch/cup_switch.sv
