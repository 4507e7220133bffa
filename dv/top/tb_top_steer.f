+define+TB_STEER
-f dv/top/tb_top.f
