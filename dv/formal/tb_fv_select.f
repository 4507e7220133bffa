rtl/pkg/cup_pkg.sv
rtl/select/cup_select.sv
dv/formal/fv_select.sv
dv/formal/tb_fv_select.sv
