+incdir+rtl
rtl/chk/sfj_cond_chk.sv
