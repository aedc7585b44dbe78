+incdir+rtl
rtl/lbuf/sfj_lbuf_select.v
rtl/lbuf/sfj_lbuf.v
