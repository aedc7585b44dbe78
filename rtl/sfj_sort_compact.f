+incdir+rtl
rtl/sort/sfj_sort_compact.v
