rtl/chk/sfj_chk_pkg.sv
-f rtl/sfj_clu_win.f
-f rtl/sfj_clu_max.f
-f rtl/chk/sfj_clu_win_chk.f
-f rtl/chk/sfj_clu_max_chk.f
rtl/chk/sfj_clu_cov.sv
dv/unit/clu/tb_clu.sv
