+incdir+rtl
rtl/chk/sfj_cal_chk.sv
