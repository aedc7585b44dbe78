rtl/chk/sfj_chk_pkg.sv
rtl/chk/sfj_rx_chk.sv
rtl/chk/sfj_ttc_chk.sv
rtl/chk/sfj_cond_chk.sv
rtl/chk/sfj_sat_chk.sv
rtl/chk/sfj_lbuf_chk.sv
rtl/chk/sfj_win_chk.sv
rtl/chk/sfj_lmax_chk.sv
rtl/chk/sfj_sort_chk.sv
rtl/chk/sfj_pu_chk.sv
rtl/chk/sfj_cal_chk.sv
rtl/chk/sfj_tx_chk.sv
rtl/chk/sfj_mht_chk.sv
rtl/chk/sfj_csr_chk.sv
rtl/chk/sfj_clu_win_chk.sv
rtl/chk/sfj_clu_max_chk.sv
rtl/chk/sfj_clu_tx_chk.sv
rtl/chk/sfj_top_chk.sv
rtl/chk/sfj_ttc_proof_chk.sv
rtl/chk/sfj_rx_proof_chk.sv
rtl/chk/sfj_sort_proof_chk.sv
rtl/chk/sfj_lmax_proof_chk.sv
-f rtl/chk/sfj_cov.f
