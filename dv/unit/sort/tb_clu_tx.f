rtl/chk/sfj_chk_pkg.sv
-f rtl/sfj_clu_tx.f
-f rtl/sfj_tx.f
-f rtl/chk/sfj_clu_tx_chk.f
rtl/chk/sfj_clu_tx_cov.sv
dv/unit/sort/tb_clu_tx.sv
