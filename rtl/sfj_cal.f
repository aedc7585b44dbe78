+incdir+rtl
rtl/cal/sfj_cal.v
