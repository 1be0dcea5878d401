-GTIME_W=16
-f dv/unit/queue_shaper/tb_queue_shaper.f
