-GTIME_W=16
-f dv/unit/shaper/tb_shaper.f
