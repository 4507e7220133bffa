rtl/pkg/cup_pkg.sv
-f rtl/regs/cup_regs.f
+incdir+build/regs
dv/regs/tb_regs.sv
