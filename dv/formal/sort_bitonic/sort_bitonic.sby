[tasks]
et1

[options]
mode bmc
depth 11

[engines]
smtbmc yices

[script]
read_slang --top sort_bitonic_fv -G ET_BITS=1 -I . sfj_sort_bitonic_level.v sfj_sort_bitonic.v sort_bitonic_fv.sv
prep -top sort_bitonic_fv

[files]
rtl/sfj_defs.vh
rtl/sort/sfj_sort_bitonic_level.v
rtl/sort/sfj_sort_bitonic.v
dv/formal/sort_bitonic/sort_bitonic_fv.sv
