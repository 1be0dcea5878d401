[tasks]
flags_0 flags_1 flags_2 flags_3 flags_4 flags_5 flags_6 flags_7 flags_8 flags_9 flags_10 flags_11 flags_12 flags_13 flags_14 : flags
miter

[options]
mode prove
flags: depth 2
miter: depth 32

[engines]
smtbmc bitwuzla

[script]
flags_0: read_slang -D SYNTHESIS -G PAIR=0 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_1: read_slang -D SYNTHESIS -G PAIR=1 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_2: read_slang -D SYNTHESIS -G PAIR=2 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_3: read_slang -D SYNTHESIS -G PAIR=3 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_4: read_slang -D SYNTHESIS -G PAIR=4 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_5: read_slang -D SYNTHESIS -G PAIR=5 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_6: read_slang -D SYNTHESIS -G PAIR=6 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_7: read_slang -D SYNTHESIS -G PAIR=7 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_8: read_slang -D SYNTHESIS -G PAIR=8 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_9: read_slang -D SYNTHESIS -G PAIR=9 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_10: read_slang -D SYNTHESIS -G PAIR=10 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_11: read_slang -D SYNTHESIS -G PAIR=11 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_12: read_slang -D SYNTHESIS -G PAIR=12 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_13: read_slang -D SYNTHESIS -G PAIR=13 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_14: read_slang -D SYNTHESIS -G PAIR=14 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags: prep -top gtm_open_flags_formal
miter: read_slang -D SYNTHESIS gtm_pkg.sv mutant.sv --top gtm_queue_shaper_look -G NUM_QUEUES=@SIZE@
miter: rename gtm_queue_shaper_look gtm_queue_shaper_look_mutant
miter: read_slang -D SYNTHESIS gtm_pkg.sv gtm_queue_shaper_look.sv look_miter.sv --top gtm_look_miter -G NUM_QUEUES=@SIZE@ -G EXACT_WAIT=0
miter: prep -flatten -top gtm_look_miter
miter: memory_map
miter: opt -keepdc
# Both copies start in the same state: merge their registers
miter: opt_merge
miter: opt_clean

[files]
@ROOT@/rtl/gtm_pkg.sv
@ROOT@/rtl/gtm_queue_shaper_open.sv
@ROOT@/rtl/gtm_queue_shaper_look.sv
@ROOT@/dv/mutants/equiv/open_flags.sv
@ROOT@/dv/mutants/equiv/look_miter.sv
mutant.sv @MUTATED@
