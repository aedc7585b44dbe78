+incdir+rtl
rtl/rx/sfj_rx_crc.v
rtl/rx/sfj_rx_lane.v
rtl/rx/sfj_rx.v
