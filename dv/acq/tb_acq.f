rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
rtl/common/cup_ram_sp.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
-f rtl/acq/cup_acq.f
dv/acq/tb_acq.sv
