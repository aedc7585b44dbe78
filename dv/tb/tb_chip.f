-f rtl/sfj_top.f
-f rtl/sfj_chk.f
-f dv/macros/macros.f
+incdir+rtl
dv/tb/tb_pkg.sv
dv/tb/tb_lane_bfm.sv
dv/tb/tb_ttc_driver.sv
dv/tb/tb_apb_bfm.sv
dv/tb/tb_out_monitor.sv
dv/tb/tb_watchdog.sv
dv/tb/chip_stimulus.sv
dv/tb/tb_chip.sv
