-f rtl/cup_rx_top.f
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
