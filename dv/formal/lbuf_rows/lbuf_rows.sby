[tasks]
bmc

[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang --top lbuf_rows_fv -I . sfj_lbuf_select.v sfj_lbuf.v lbuf_rows_fv.sv
prep -top lbuf_rows_fv

[files]
sfj_defs.vh dv/formal/lbuf_rows/sfj_defs_small.vh
sfj_defs_block.vh rtl/sfj_defs.vh
rtl/lbuf/sfj_lbuf_select.v
rtl/lbuf/sfj_lbuf.v
dv/formal/lbuf_rows/lbuf_rows_fv.sv
