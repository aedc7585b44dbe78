+incdir+rtl
rtl/chk/sfj_sort_chk.sv
