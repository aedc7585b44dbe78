+incdir+rtl
rtl/win/sfj_win_size.v
rtl/win/sfj_win.v
