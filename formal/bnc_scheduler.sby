[tasks]
bmc
bmc_one
cover
cover_pass
cover_one
progress

[options]
bmc: mode bmc
bmc: depth 13
bmc_one: mode bmc
bmc_one: depth 18
cover: mode cover
cover: depth 20
cover_pass: mode cover
cover_pass: depth 24
cover_one: mode cover
cover_one: depth 45
progress: mode bmc
progress: depth 68

[engines]
bmc: smtbmc yices
bmc_one: abc bmc3
cover: smtbmc yices
cover_pass: smtbmc yices
cover_one: smtbmc yices
progress: abc bmc3

[script]
read_slang --ignore-assertions --top bnc_scheduler -G CODEWORDS=4 bnc_pkg.sv bnc_ram_1r1w.sv bnc_fifo.sv bnc_reset_stage.sv bnc_control_pkg.sv bnc_frame_table.sv bnc_edf_select.sv bnc_drr.sv bnc_cw_table.sv bnc_pass_select.sv bnc_pass_control.sv bnc_dispatch.sv bnc_job_table.sv bnc_job_account.sv bnc_scheduler.sv
bmc: read_slang -Wno-undefined-param-override -D NO_BOUND --top bnc_scheduler_fv bnc_pkg.sv bnc_scheduler_fv.sv
bmc_one: read_slang -Wno-undefined-param-override -D NO_BOUND -G MAX_JOBS=1 -G LIMIT=1 --top bnc_scheduler_fv bnc_pkg.sv bnc_scheduler_fv.sv
cover: read_slang -Wno-undefined-param-override -D NO_BOUND -D COVER_PASS --top bnc_scheduler_fv bnc_pkg.sv bnc_scheduler_fv.sv
cover_pass: read_slang -Wno-undefined-param-override -D NO_BOUND -D COVER_EXTRA -G MAX_JOBS=1 --top bnc_scheduler_fv bnc_pkg.sv bnc_scheduler_fv.sv
cover_one: read_slang -Wno-undefined-param-override -D NO_BOUND -D COVER_WATCHDOG -G MAX_JOBS=1 -G LIMIT=1 --top bnc_scheduler_fv bnc_pkg.sv bnc_scheduler_fv.sv
progress: read_slang -Wno-undefined-param-override -D NO_UNIQUE -D NO_DECODE -G MAX_JOBS=1 -G LIMIT=1 -G DECODE_WAIT=2 -G RESULT_WAIT=2 -G WRITE_WAIT=2 -G ACCEPT_WAIT=2 -G BOUND=64 --top bnc_scheduler_fv bnc_pkg.sv bnc_scheduler_fv.sv
prep -top bnc_scheduler_fv
flatten
opt -fast
splitnets -driver
opt_clean
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_reset_stage.sv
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
formal/bnc_scheduler_fv.sv
