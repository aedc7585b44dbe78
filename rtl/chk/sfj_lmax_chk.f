+incdir+rtl
rtl/chk/sfj_lmax_chk.sv
