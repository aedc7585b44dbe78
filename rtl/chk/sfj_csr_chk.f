+incdir+rtl
rtl/chk/sfj_csr_chk.sv
