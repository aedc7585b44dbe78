-f build/gatesim/sfj_top/netlist.f
-f dv/macros/macros.f
dv/gate/sfj_gate_chk.sv
dv/gate/sfj_top_gate_bind.sv
rtl/chk/sfj_chk_pkg.sv
-f dv/tb/tb_top.f
