+incdir+rtl
rtl/clu/sfj_clu_max.v
