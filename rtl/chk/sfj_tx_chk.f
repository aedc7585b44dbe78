+incdir+rtl
rtl/chk/sfj_tx_chk.sv
