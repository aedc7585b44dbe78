-f rtl/sfj_rx.f
-f rtl/chk/sfj_rx_chk.f
dv/unit/rx/tb_rx.sv
