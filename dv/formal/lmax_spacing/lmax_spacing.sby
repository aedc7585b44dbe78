[tasks]
full
reach

[options]
full: mode prove
full: depth 8
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
full: read_slang --top lmax_spacing_fv -I . sfj_lmax_size.v sfj_lmax.v lmax_spacing_fv.sv
reach: read_slang --top lmax_spacing_fv -G SUM_BITS=3 -G ET_BITS=2 -I . sfj_lmax_size.v sfj_lmax.v lmax_spacing_fv.sv
prep -top lmax_spacing_fv

[files]
rtl/sfj_defs.vh
rtl/lmax/sfj_lmax_size.v
rtl/lmax/sfj_lmax.v
dv/formal/lmax_spacing/lmax_spacing_fv.sv
