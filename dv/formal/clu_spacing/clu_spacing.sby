[tasks]
small
full
reach

[options]
small: mode prove
small: depth 6
full: mode prove
full: depth 6
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
small: read_slang --top clu_spacing_fv -G CORE_COLS=4 -G SUM_BITS=3 -I . sfj_clu_max.v clu_spacing_fv.sv
full: read_slang --top clu_spacing_fv -G CORE_COLS=16 -G SUM_BITS=13 -I . sfj_clu_max.v clu_spacing_fv.sv
reach: read_slang --top clu_spacing_fv -G CORE_COLS=4 -G SUM_BITS=3 -I . sfj_clu_max.v clu_spacing_fv.sv
prep -top clu_spacing_fv

[files]
rtl/sfj_defs.vh
rtl/clu/sfj_clu_max.v
dv/formal/clu_spacing/clu_spacing_fv.sv
