+incdir+rtl
rtl/chk/sfj_lmax_cov.sv
rtl/chk/sfj_sort_cov.sv
rtl/chk/sfj_pu_cov.sv
rtl/chk/sfj_cal_cov.sv
rtl/chk/sfj_halo_cov.sv
rtl/chk/sfj_tx_cov.sv
rtl/chk/sfj_mht_cov.sv
rtl/chk/sfj_ttc_cov.sv
rtl/chk/sfj_lbuf_cov.sv
rtl/chk/sfj_csr_cov.sv
rtl/chk/sfj_cond_cov.sv
rtl/chk/sfj_clu_cov.sv
rtl/chk/sfj_clu_tx_cov.sv
