rtl/pkg/cup_pkg.sv
rtl/common/cup_fifo.sv
rtl/common/cup_ram_sp.sv
rtl/macros/fakeram7_2048x39.sv
-f rtl/llr_out/cup_llr_out.f
dv/llr_out/tb_llr_out.sv
