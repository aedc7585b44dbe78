[tasks]
size0_offset0
size0_offset1
size0_offset2
size0_offset3
size0_offset4
size1_last12
size2_offset2
clu_list0_offset0
clu_list0_offset1
clu_list0_offset2
clu_list0_offset3
clu_list1_last16

[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
size0_offset0: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=0 -G STRIDE=5 -I . sfj_sort_compact.v sort_compact_fv.sv
size0_offset1: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=1 -G STRIDE=5 -I . sfj_sort_compact.v sort_compact_fv.sv
size0_offset2: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=2 -G STRIDE=5 -I . sfj_sort_compact.v sort_compact_fv.sv
size0_offset3: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=3 -G STRIDE=5 -I . sfj_sort_compact.v sort_compact_fv.sv
size0_offset4: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=4 -G STRIDE=5 -I . sfj_sort_compact.v sort_compact_fv.sv
size1_last12: read_slang --top sort_compact_fv -G SIZE_CHECKED=1 -G OFFSET=52 -G STRIDE=1 -I . sfj_sort_compact.v sort_compact_fv.sv
size2_offset2: read_slang --top sort_compact_fv -G SIZE_CHECKED=2 -G OFFSET=2 -G STRIDE=5 -I . sfj_sort_compact.v sort_compact_fv.sv
clu_list0_offset0: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=0 -G STRIDE=4 -G LISTS=2 -G BOUND=16 -G REC_W=28 -G ET_LSB=15 -I . sfj_sort_compact.v sort_compact_fv.sv
clu_list0_offset1: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=1 -G STRIDE=4 -G LISTS=2 -G BOUND=16 -G REC_W=28 -G ET_LSB=15 -I . sfj_sort_compact.v sort_compact_fv.sv
clu_list0_offset2: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=2 -G STRIDE=4 -G LISTS=2 -G BOUND=16 -G REC_W=28 -G ET_LSB=15 -I . sfj_sort_compact.v sort_compact_fv.sv
clu_list0_offset3: read_slang --top sort_compact_fv -G SIZE_CHECKED=0 -G OFFSET=3 -G STRIDE=4 -G LISTS=2 -G BOUND=16 -G REC_W=28 -G ET_LSB=15 -I . sfj_sort_compact.v sort_compact_fv.sv
clu_list1_last16: read_slang --top sort_compact_fv -G SIZE_CHECKED=1 -G OFFSET=48 -G STRIDE=1 -G LISTS=2 -G BOUND=16 -G REC_W=28 -G ET_LSB=15 -I . sfj_sort_compact.v sort_compact_fv.sv
prep -top sort_compact_fv

[files]
rtl/sfj_defs.vh
rtl/sort/sfj_sort_compact.v
dv/formal/sort_compact/sort_compact_fv.sv
