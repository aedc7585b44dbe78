-f build/gatesim/netlist.f
-f dv/macros/macros.f
dv/gate/sfj_gate_chk.sv
-f dv/tb/tb_top.f
