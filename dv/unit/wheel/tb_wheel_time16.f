-GTIME_W=16
-f dv/unit/wheel/tb_wheel.f
