[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gtm_pkg.sv mutant.sv --top gtm_queue_shaper_look -G NUM_QUEUES=@SIZE@
rename gtm_queue_shaper_look gtm_queue_shaper_look_mutant
read_slang -D SYNTHESIS gtm_pkg.sv gtm_queue_shaper_look.sv look_miter.sv --top gtm_look_miter -G NUM_QUEUES=@SIZE@ -G EXACT_WAIT=1
prep -flatten -top gtm_look_miter
memory_map
opt -keepdc
# Both copies start in the same state: merge their registers
opt_merge
opt_clean

[files]
@ROOT@/rtl/gtm_pkg.sv
@ROOT@/rtl/gtm_queue_shaper_look.sv
@ROOT@/dv/mutants/equiv/look_miter.sv
mutant.sv @MUTATED@
