+incdir+rtl
rtl/chk/sfj_merge_cov.sv
