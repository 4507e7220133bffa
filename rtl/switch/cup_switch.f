rtl/switch/cup_switch_due.sv
rtl/switch/cup_switch_arm.sv
rtl/switch/cup_switch_lane.sv
rtl/switch/cup_switch_mode.sv
rtl/switch/cup_switch.sv
