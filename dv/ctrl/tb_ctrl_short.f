+define+CTRL_SHORT_SECOND
-f dv/ctrl/tb_ctrl.f
