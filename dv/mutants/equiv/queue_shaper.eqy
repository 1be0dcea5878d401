[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/gtm_pkg.sv @ROOT@/rtl/lib/gtm_ram_1r1w.sv @ROOT@/rtl/lib/gtm_mul_pipe.sv @ROOT@/rtl/gtm_queue_shaper_wait.sv @ROOT@/rtl/gtm_queue_shaper_refill.sv @ROOT@/rtl/gtm_queue_shaper_open.sv @ROOT@/rtl/gtm_queue_shaper_look.sv @ROOT@/rtl/gtm_queue_shaper_bucket.sv @ROOT@/rtl/gtm_queue_shaper.sv --top gtm_queue_shaper -G NUM_QUEUES=@SIZE@
prep -top gtm_queue_shaper
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/gtm_pkg.sv @ROOT@/rtl/lib/gtm_ram_1r1w.sv @ROOT@/rtl/lib/gtm_mul_pipe.sv @ROOT@/rtl/gtm_queue_shaper_wait.sv @ROOT@/rtl/gtm_queue_shaper_refill.sv @ROOT@/rtl/gtm_queue_shaper_open.sv @MUTATED@ @ROOT@/rtl/gtm_queue_shaper_bucket.sv @ROOT@/rtl/gtm_queue_shaper.sv --top gtm_queue_shaper -G NUM_QUEUES=@SIZE@
prep -top gtm_queue_shaper
memory_map
opt_clean

[strategy sat]
use sat
depth 5
