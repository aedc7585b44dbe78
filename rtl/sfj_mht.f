+incdir+rtl
rtl/mht/sfj_mht.v
