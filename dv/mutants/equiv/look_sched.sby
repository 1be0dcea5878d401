[tasks]
flags_0 flags_1 flags_2 flags_3 flags_4 flags_5 flags_6 flags_7 flags_8 flags_9 flags_10 flags_11 flags_12 flags_13 flags_14 flags_15 flags_16 flags_17 flags_18 flags_19 flags_20 flags_21 flags_22 flags_23 flags_24 flags_25 flags_26 flags_27 flags_28 flags_29 : flags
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
flags_15: read_slang -D SYNTHESIS -G PAIR=15 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_16: read_slang -D SYNTHESIS -G PAIR=16 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_17: read_slang -D SYNTHESIS -G PAIR=17 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_18: read_slang -D SYNTHESIS -G PAIR=18 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_19: read_slang -D SYNTHESIS -G PAIR=19 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_20: read_slang -D SYNTHESIS -G PAIR=20 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_21: read_slang -D SYNTHESIS -G PAIR=21 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_22: read_slang -D SYNTHESIS -G PAIR=22 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_23: read_slang -D SYNTHESIS -G PAIR=23 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_24: read_slang -D SYNTHESIS -G PAIR=24 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_25: read_slang -D SYNTHESIS -G PAIR=25 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_26: read_slang -D SYNTHESIS -G PAIR=26 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_27: read_slang -D SYNTHESIS -G PAIR=27 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_28: read_slang -D SYNTHESIS -G PAIR=28 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
flags_29: read_slang -D SYNTHESIS -G PAIR=29 gtm_pkg.sv gtm_queue_shaper_open.sv open_flags.sv --top gtm_open_flags_formal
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
