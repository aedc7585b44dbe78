rtl/chk/sfj_chk_pkg.sv
-f rtl/sfj_clu_sort.f
-f rtl/chk/sfj_sort_chk.f
rtl/chk/sfj_sort_proof_chk.sv
rtl/chk/sfj_sort_cov.sv
dv/unit/sort/tb_clu_sort.sv
