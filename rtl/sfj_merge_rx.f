+incdir+rtl
rtl/merge/sfj_merge_crc.v
rtl/merge/sfj_merge_rx_delay.v
rtl/merge/sfj_merge_rx.v
