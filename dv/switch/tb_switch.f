rtl/pkg/cup_pkg.sv
-f rtl/switch/cup_switch.f
dv/switch/tb_switch_unit.sv
dv/switch/tb_switch.sv
