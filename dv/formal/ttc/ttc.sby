[tasks]
orbit4
full

[options]
mode prove

[engines]
abc pdr

[script]
orbit4: read_slang --top ttc_fv -G ORBIT_LEN_MAX=4 -I . sfj_ttc.v ttc_fv.sv
full: read_slang --top ttc_fv -I . sfj_ttc.v ttc_fv.sv
prep -top ttc_fv

[files]
rtl/sfj_defs.vh
rtl/ttc/sfj_ttc.v
dv/formal/ttc/ttc_fv.sv
