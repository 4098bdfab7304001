rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_fifo.sv
rtl/control/bnc_reset_copy.sv
rtl/control/bnc_host_frame.sv
rtl/control/bnc_code_shadow.sv
rtl/control/bnc_user_table.sv
rtl/control/bnc_job_check.sv
rtl/control/bnc_host.sv
dv/bfm/bnc_axil_host.sv
dv/bfm/bnc_watchdog.sv
dv/unit/host/tb_host.sv
