+incdir+rtl
rtl/chk/sfj_chk_pkg.sv
rtl/chk/sfj_merge_rx_chk.sv
rtl/chk/sfj_merge_sort_chk.sv
rtl/chk/sfj_merge_sum_chk.sv
rtl/chk/sfj_merge_tx_chk.sv
rtl/chk/sfj_merge_csr_chk.sv
rtl/chk/sfj_merge_chk.sv
-f rtl/chk/sfj_merge_cov.f
