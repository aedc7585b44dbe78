+incdir+rtl
rtl/clu/sfj_clu_win.v
