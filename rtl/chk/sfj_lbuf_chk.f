+incdir+rtl
rtl/chk/sfj_lbuf_chk.sv
