[tasks]
row0 rows
row1 rows
row2 rows
row3 rows
full
reach

[options]
rows: mode prove
rows: depth 7
full: mode prove
full: depth 7
reach: mode cover
reach: depth 8

[engines]
smtbmc yices

[script]
row0: read_slang --top lmax_order_fv -G KEY_FREE=68165696 -G ROW_FIRST=0 -G ROW_LAST=0 -I . sfj_lmax_size.v sfj_lmax.v lmax_order_fv.sv
row1: read_slang --top lmax_order_fv -G KEY_FREE=68165696 -G ROW_FIRST=1 -G ROW_LAST=1 -I . sfj_lmax_size.v sfj_lmax.v lmax_order_fv.sv
row2: read_slang --top lmax_order_fv -G KEY_FREE=68165696 -G ROW_FIRST=2 -G ROW_LAST=2 -I . sfj_lmax_size.v sfj_lmax.v lmax_order_fv.sv
row3: read_slang --top lmax_order_fv -G KEY_FREE=68165696 -G ROW_FIRST=3 -G ROW_LAST=3 -I . sfj_lmax_size.v sfj_lmax.v lmax_order_fv.sv
full: read_slang --top lmax_order_fv -I . sfj_lmax_size.v sfj_lmax.v lmax_order_fv.sv
reach: read_slang --top lmax_order_fv -G KEY_FREE=68165696 -I . sfj_lmax_size.v sfj_lmax.v lmax_order_fv.sv
prep -top lmax_order_fv

[files]
rtl/sfj_defs.vh
rtl/lmax/sfj_lmax_size.v
rtl/lmax/sfj_lmax.v
dv/formal/lmax_order/lmax_order_fv.sv
