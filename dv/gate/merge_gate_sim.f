-f build/gatesim/sfj_merge/netlist.f
dv/gate/sfj_gate_chk.sv
dv/gate/sfj_merge_gate_bind.sv
rtl/chk/sfj_chk_pkg.sv
-f dv/merge/tb_merge_tb.f
