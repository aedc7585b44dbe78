rtl/chk/sfj_chk_pkg.sv
-f rtl/sfj_sort_compact.f
-f rtl/sfj_sort_merge.f
-f rtl/chk/sfj_sort_chk.f
rtl/chk/sfj_sort_proof_chk.sv
dv/unit/sort/tb_sort.sv
