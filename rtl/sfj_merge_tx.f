+incdir+rtl
rtl/merge/sfj_merge_crc.v
rtl/merge/sfj_merge_tx_clu.v
rtl/merge/sfj_merge_tx.v
