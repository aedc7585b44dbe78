+incdir+rtl
rtl/chk/sfj_win_chk.sv
