+incdir+rtl
rtl/chk/sfj_mht_chk.sv
