+incdir+rtl
rtl/sort/sfj_sort_compact.v
rtl/sort/sfj_sort_bitonic_level.v
rtl/sort/sfj_sort_bitonic.v
rtl/sort/sfj_sort_merge.v
rtl/sort/sfj_clu_sort.v
