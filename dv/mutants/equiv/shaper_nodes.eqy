[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/gtm_pkg.sv @ROOT@/rtl/gtm_shaper_nodes.sv --top gtm_shaper_nodes -G NUM_BUCKETS=@SIZE@
prep -top gtm_shaper_nodes
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/gtm_pkg.sv @MUTATED@ --top gtm_shaper_nodes -G NUM_BUCKETS=@SIZE@
prep -top gtm_shaper_nodes
memory_map
opt_clean

[strategy sat]
use sat
depth 5
