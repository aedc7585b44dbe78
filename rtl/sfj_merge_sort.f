+incdir+rtl
rtl/merge/sfj_merge_net_below.v
rtl/merge/sfj_merge_net_level.v
rtl/merge/sfj_merge_net_merge.v
rtl/merge/sfj_merge_net.v
rtl/merge/sfj_merge_sort.v
