+define+IZS_TB_MAX_BEAMS=64
-f dv/tb/tb_top.f
