+incdir+rtl
rtl/sat/sfj_sat_table.v
rtl/sat/sfj_sat.v
