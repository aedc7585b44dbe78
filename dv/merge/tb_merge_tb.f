+incdir+dv/merge
dv/merge/tb_merge_port_driver.sv
dv/merge/tb_merge_apb_driver.sv
dv/merge/tb_merge_monitor.sv
dv/merge/tb_merge_watchdog.sv
dv/merge/tb_merge.sv
