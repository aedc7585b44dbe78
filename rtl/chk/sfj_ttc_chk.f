+incdir+rtl
rtl/chk/sfj_ttc_chk.sv
