+define+TB_RX_CHAINS=2
-f dv/top/tb_top.f
