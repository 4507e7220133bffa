-f dv/switch/tb_switch.f
dv/switch/tb_switch_dual.sv
