rtl/switch/cup_switch_due.sv
rtl/switch/cup_switch_table.sv
rtl/switch/cup_switch_mode.sv
rtl/switch/cup_switch.sv
