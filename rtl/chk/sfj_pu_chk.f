+incdir+rtl
rtl/chk/sfj_pu_chk.sv
