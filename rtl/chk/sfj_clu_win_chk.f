+incdir+rtl
rtl/chk/sfj_clu_win_chk.sv
