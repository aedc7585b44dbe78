-f rtl/sfj_top.f
-f rtl/sfj_chk.f
-f dv/macros/macros.f
-f dv/tb/tb_top.f
dv/tb/tb_counter_preset.sv
