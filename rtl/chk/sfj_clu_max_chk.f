+incdir+rtl
rtl/chk/sfj_clu_max_chk.sv
