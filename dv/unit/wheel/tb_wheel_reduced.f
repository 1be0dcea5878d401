-GNUM_QUEUES=512
-f dv/unit/wheel/tb_wheel.f
