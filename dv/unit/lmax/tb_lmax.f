rtl/chk/sfj_chk_pkg.sv
-f rtl/sfj_lmax.f
-f rtl/chk/sfj_lmax_chk.f
rtl/chk/sfj_lmax_proof_chk.sv
dv/unit/lmax/tb_lmax.sv
