+incdir+rtl
rtl/merge/sfj_merge_sum.v
