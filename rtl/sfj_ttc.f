+incdir+rtl
rtl/ttc/sfj_ttc.v
