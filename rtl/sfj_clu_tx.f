+incdir+rtl
rtl/clu/sfj_clu_tx.v
