rtl/pkg/cup_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/common/cup_ram_sp.sv
rtl/common/cup_div.sv
rtl/common/cup_mul_split.sv
rtl/fft/cup_fft_twiddle_pkg.sv
-f rtl/profile/cup_profile.f
dv/profile/tb_profile.sv
