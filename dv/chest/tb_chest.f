rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/common/cup_ram_sp.sv
-f rtl/chest/cup_chest.f
rtl/fft/cup_fft_twiddle_pkg.sv
-f rtl/profile/cup_profile.f
dv/chest/tb_chest.sv
