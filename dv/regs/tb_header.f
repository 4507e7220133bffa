rtl/pkg/cup_pkg.sv
rtl/regs/cup_reg_pkg.sv
dv/regs/tb_header.sv
