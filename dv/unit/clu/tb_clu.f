-f rtl/sfj_clu_win.f
-f rtl/sfj_clu_max.f
dv/unit/clu/tb_clu.sv
