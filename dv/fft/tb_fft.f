rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/common/cup_fifo.sv
rtl/common/cup_ram_sp.sv
-f rtl/fft/cup_fft.f
dv/fft/tb_fft.sv
