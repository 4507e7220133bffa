rtl/pkg/cup_pkg.sv
rtl/switch/cup_switch_due.sv
rtl/switch/cup_switch_arm.sv
rtl/switch/cup_switch_lane.sv
rtl/switch/cup_switch_mode.sv
rtl/switch/cup_switch.sv
dv/formal/fv_switch.sv
dv/formal/tb_fv_switch.sv
