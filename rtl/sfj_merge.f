+incdir+rtl
rtl/merge/sfj_merge_crc.v
rtl/merge/sfj_merge_rx_delay.v
rtl/merge/sfj_merge_rx.v
rtl/merge/sfj_merge_net_below.v
rtl/merge/sfj_merge_net_level.v
rtl/merge/sfj_merge_net_merge.v
rtl/merge/sfj_merge_net.v
rtl/merge/sfj_merge_sort.v
rtl/merge/sfj_merge_sum.v
rtl/merge/sfj_merge_tx_clu.v
rtl/merge/sfj_merge_tx.v
rtl/merge/sfj_merge_csr.v
rtl/merge/sfj_merge.v
