+incdir+rtl
rtl/chk/sfj_top_chk.sv
