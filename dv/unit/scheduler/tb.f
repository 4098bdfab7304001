// The run of this testbench costs far more than its build, because every
// cycle evaluates the 512-entry codeword table, so its per-cycle C++ is
// optimized whatever the unit default (the later OPT_FAST wins). The cold
// files, which hold the coverage points' setup, stay unoptimized.
-MAKEFLAGS OPT_FAST=-O1
rtl/pkg/bnc_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_fifo.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_frame_table.sv
rtl/control/bnc_edf_select.sv
rtl/control/bnc_drr.sv
rtl/control/bnc_cw_table.sv
rtl/control/bnc_pass_select.sv
rtl/control/bnc_pass_control.sv
rtl/control/bnc_dispatch.sv
rtl/control/bnc_job_table.sv
rtl/control/bnc_job_account.sv
rtl/control/bnc_scheduler.sv
dv/bfm/bnc_watchdog.sv
formal/bnc_codeword_owner_sva.sv
dv/unit/scheduler/tb_scheduler.sv
