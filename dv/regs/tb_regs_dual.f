-f dv/regs/tb_regs.f
dv/regs/tb_regs_dual.sv
