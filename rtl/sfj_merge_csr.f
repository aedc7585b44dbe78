+incdir+rtl
rtl/merge/sfj_merge_csr.v
