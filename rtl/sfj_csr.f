+incdir+rtl
rtl/common/sfj_ram_sp.v
rtl/csr/sfj_csr_cfg.v
rtl/csr/sfj_csr_cnt.v
rtl/csr/sfj_csr_spy_mem.v
rtl/csr/sfj_csr_spy.v
rtl/csr/sfj_csr.v
