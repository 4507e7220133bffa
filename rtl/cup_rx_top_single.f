-GRX_CHAINS=1
-f rtl/cup_rx_top.f
