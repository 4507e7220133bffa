rtl/pkg/cup_pkg.sv
rtl/regs/cup_reg_pkg.sv
rtl/regs/cup_regs_evq.sv
dv/formal/fv_regs_evq.sv
dv/formal/tb_fv_regs_evq.sv
