dv/top/tb_top_pkg.sv
dv/top/tb_top_models.sv
