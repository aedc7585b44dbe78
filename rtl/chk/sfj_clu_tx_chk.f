+incdir+rtl
rtl/chk/sfj_clu_tx_chk.sv
