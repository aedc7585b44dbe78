+incdir+rtl
rtl/chk/sfj_sat_chk.sv
