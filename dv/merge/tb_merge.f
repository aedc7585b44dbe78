-f rtl/sfj_merge.f
-f rtl/sfj_merge_chk.f
-f dv/merge/tb_merge_tb.f
