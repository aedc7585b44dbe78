+incdir+rtl
rtl/pu/sfj_pu_recip.v
rtl/pu/sfj_pu_row.v
rtl/pu/sfj_pu.v
