[tasks]
list4

[options]
mode prove
depth 14

[engines]
smtbmc --basecase yices
smtbmc --induction bitwuzla

[script]
read_slang --top sort_merge_fv -G ET_BITS=2 -I . sort_bitonic_stub.sv sfj_sort_merge.v sort_merge_fv.sv
prep -top sort_merge_fv

[files]
sfj_defs.vh dv/formal/sort_merge/sfj_defs_small.vh
sfj_defs_block.vh rtl/sfj_defs.vh
dv/formal/sort_merge/sort_bitonic_stub.sv
rtl/sort/sfj_sort_merge.v
dv/formal/sort_merge/sort_merge_fv.sv
