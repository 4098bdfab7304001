dv/bfm/bnc_ant_driver.sv
dv/bfm/bnc_axil_host.sv
dv/bfm/bnc_axi_mem.sv
dv/bfm/bnc_watchdog.sv
dv/bfm/bnc_irq_monitor.sv
dv/bfm/bnc_job_tracker.sv
dv/tb/bnc_top_monitor.sv
dv/tb/bnc_pass_monitor.sv
dv/tb/bnc_write_monitor.sv
dv/tb/bnc_soft_checker.sv
dv/tb/bnc_slot_monitor.sv
dv/tb/tb_top.sv
dv/tb/bnc_cover.sv
