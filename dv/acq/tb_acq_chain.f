rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
rtl/common/cup_ram_sp.sv
rtl/common/cup_fifo.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
-f rtl/fft/cup_fft.f
-f rtl/chest/cup_chest.f
-f rtl/acq/cup_acq.f
dv/acq/tb_acq_chain.sv
