rtl/gtm_pkg.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_mul_pipe.sv
rtl/gtm_queue_shaper_wait.sv
rtl/gtm_queue_shaper_refill.sv
rtl/gtm_queue_shaper_open.sv
rtl/gtm_queue_shaper_look.sv
rtl/gtm_queue_shaper_bucket.sv
rtl/gtm_queue_shaper.sv
dv/unit/queue_shaper/tb_queue_shaper.sv
dv/bind/gtm_queue_shaper_checks.sv
