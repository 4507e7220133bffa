+define+CTRL_CHAINS=2
-f dv/ctrl/tb_ctrl.f
