+incdir+rtl
rtl/chk/sfj_rx_chk.sv
