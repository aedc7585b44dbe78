-f rtl/sfj_top.f
-f rtl/sfj_chk.f
-f dv/macros/macros.f
-f rtl/sfj_merge.f
-f rtl/sfj_merge_chk.f
+incdir+rtl
+incdir+dv/merge
dv/tb/tb_pkg.sv
dv/tb/tb_lane_bfm.sv
dv/tb/tb_ttc_driver.sv
dv/tb/tb_apb_bfm.sv
dv/tb/tb_out_monitor.sv
dv/tb/tb_watchdog.sv
dv/tb/chip_stimulus.sv
dv/tb/chip4_instance.sv
dv/merge/tb_merge_apb_driver.sv
dv/merge/tb_merge_monitor.sv
dv/merge/tb_merge_watchdog.sv
dv/tb/tb_chip4.sv
