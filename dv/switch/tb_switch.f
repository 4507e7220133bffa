rtl/pkg/cup_pkg.sv
rtl/switch/cup_switch.sv
dv/switch/tb_switch.sv
