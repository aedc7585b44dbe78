-f rtl/sfj_lmax.f
-f rtl/chk/sfj_lmax_chk.f
dv/unit/lmax/tb_lmax.sv
