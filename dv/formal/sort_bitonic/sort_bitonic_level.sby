[tasks]
first
merge8
trim4
last

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
first: read_slang --top sort_bitonic_level_fv -G BLOCK=2 -G DISTANCE=1 -G CLEAR_EMPTY=1 -I . sfj_sort_bitonic_level.v sort_bitonic_level_fv.sv
merge8: read_slang --top sort_bitonic_level_fv -G BLOCK=16 -G DISTANCE=8 -I . sfj_sort_bitonic_level.v sort_bitonic_level_fv.sv
trim4: read_slang --top sort_bitonic_level_fv -G BLOCK=16 -G DISTANCE=4 -G OUT_COUNT=12 -I . sfj_sort_bitonic_level.v sort_bitonic_level_fv.sv
last: read_slang --top sort_bitonic_level_fv -G BLOCK=16 -G DISTANCE=1 -G IN_COUNT=12 -G OUT_COUNT=12 -G KEEP_SLOT=0 -I . sfj_sort_bitonic_level.v sort_bitonic_level_fv.sv
prep -top sort_bitonic_level_fv

[files]
rtl/sfj_defs.vh
rtl/sort/sfj_sort_bitonic_level.v
dv/formal/sort_bitonic/sort_bitonic_level_fv.sv
