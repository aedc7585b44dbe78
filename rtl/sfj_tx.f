+incdir+rtl
rtl/tx/sfj_tx_sums.v
rtl/tx/sfj_tx.v
