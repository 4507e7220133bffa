rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
-f rtl/regs/cup_regs.f
dv/regs/tb_regs.sv
