[gold]
read_slang -D SYNTHESIS --empty-blackboxes @ROOT@/rtl/gtm_pkg.sv @ROOT@/dv/mutants/equiv/ram_1r1w_box.sv @ROOT@/rtl/gtm_mcast.sv --top gtm_mcast
prep -top gtm_mcast
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --empty-blackboxes @ROOT@/rtl/gtm_pkg.sv @ROOT@/dv/mutants/equiv/ram_1r1w_box.sv @MUTATED@ --top gtm_mcast
prep -top gtm_mcast
memory_map
opt_clean

[strategy pdr]
use sby
engine abc pdr
