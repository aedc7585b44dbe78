-f rtl/sfj_sort.f
-f rtl/chk/sfj_sort_chk.f
rtl/chk/sfj_sort_proof_chk.sv
dv/unit/sort/tb_sort.sv
