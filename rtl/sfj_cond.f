+incdir+rtl
rtl/cond/sfj_cond.v
