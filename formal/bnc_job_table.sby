[tasks]
watchdog_prove
watchdog_long_prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_job_table bnc_pkg.sv bnc_control_pkg.sv bnc_job_table.sv
watchdog_prove: read_slang -D FORMAL_PROBES --top bnc_job_table_fv bnc_pkg.sv bnc_control_pkg.sv bnc_job_table_fv.sv
watchdog_long_prove: read_slang -D FORMAL_PROBES -G LIMIT=200 --top bnc_job_table_fv bnc_pkg.sv bnc_control_pkg.sv bnc_job_table_fv.sv
hierarchy -top bnc_job_table_fv
proc
flatten
connect -set watch_index u_job_table.watch_index_r
connect -set watch_check u_job_table.watch_check_r
connect -set watch_job u_job_table.watch_job_r
connect -set watch_time u_job_table.watch_time_r
connect -set watch_compare u_job_table.watch_compare_r
connect -set watch_compare_job u_job_table.watch_compare_job_r
connect -set watch_compare_time u_job_table.watch_compare_time_r
connect -set watch_elapsed u_job_table.watch_elapsed_r
prep -top bnc_job_table_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_job_table.sv
formal/bnc_job_table_fv.sv
