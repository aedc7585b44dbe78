+incdir+rtl
rtl/lmax/sfj_lmax_size.v
rtl/lmax/sfj_lmax.v
