+incdir+rtl
rtl/rx/sfj_rx_crc.v
rtl/rx/sfj_rx_lane.v
rtl/rx/sfj_rx.v
rtl/ttc/sfj_ttc.v
rtl/cond/sfj_cond.v
rtl/sat/sfj_sat_table.v
rtl/sat/sfj_sat.v
rtl/clu/sfj_clu_win.v
rtl/clu/sfj_clu_max.v
rtl/lbuf/sfj_lbuf_select.v
rtl/lbuf/sfj_lbuf.v
rtl/win/sfj_win_size.v
rtl/win/sfj_win.v
rtl/lmax/sfj_lmax_size.v
rtl/lmax/sfj_lmax.v
rtl/sort/sfj_sort_compact.v
rtl/sort/sfj_sort_bitonic_level.v
rtl/sort/sfj_sort_bitonic.v
rtl/sort/sfj_sort_merge.v
rtl/sort/sfj_clu_sort.v
rtl/clu/sfj_clu_tx.v
rtl/pu/sfj_pu_recip.v
rtl/pu/sfj_pu_row.v
rtl/pu/sfj_pu.v
rtl/cal/sfj_cal.v
rtl/mht/sfj_mht.v
rtl/tx/sfj_tx_sums.v
rtl/tx/sfj_tx.v
rtl/common/sfj_ram_sp.v
rtl/csr/sfj_csr_cfg.v
rtl/csr/sfj_csr_cnt.v
rtl/csr/sfj_csr_spy_mem.v
rtl/csr/sfj_csr_spy.v
rtl/csr/sfj_csr.v
rtl/sfj_top.v
