rtl/regs/cup_reg_pkg.sv
rtl/regs/cup_regs_apb.sv
rtl/regs/cup_regs_core.sv
rtl/regs/cup_regs_stat.sv
rtl/regs/cup_regs_frame.sv
rtl/regs/cup_regs.sv
