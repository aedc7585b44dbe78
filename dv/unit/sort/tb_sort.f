-f rtl/sfj_sort.f
-f rtl/chk/sfj_sort_chk.f
dv/unit/sort/tb_sort.sv
