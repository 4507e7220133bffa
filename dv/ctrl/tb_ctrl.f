+incdir+dv/ctrl
-f rtl/sim.f
dv/top/tb_top_pkg.sv
dv/ctrl/tb_ctrl.sv
