[tasks]
full

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top ttc_fv -I . sfj_ttc.v ttc_fv.sv
prep -top ttc_fv

[files]
rtl/sfj_defs.vh
rtl/ttc/sfj_ttc.v
dv/formal/ttc/ttc_fv.sv
