-f rtl/sim.f
dv/top/tb_top_if.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top_host.sv
dv/top/tb_top_pps.sv
