[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top sort_merge_fv -I . sort_bitonic_stub.sv sfj_sort_merge.v sort_merge_fv.sv
prep -top sort_merge_fv

[files]
rtl/sfj_defs.vh
dv/formal/sort_merge/sort_bitonic_stub.sv
rtl/sort/sfj_sort_merge.v
dv/formal/sort_merge/sort_merge_fv.sv
