rtl/chk/sfj_chk_pkg.sv
-f rtl/sfj_rx.f
-f rtl/chk/sfj_rx_chk.f
rtl/chk/sfj_rx_proof_chk.sv
dv/unit/rx/tb_rx.sv
