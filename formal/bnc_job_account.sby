[tasks]
completion_prove
completion_cover

[options]
completion_prove: mode prove
completion_prove: depth 8
completion_cover: mode cover
completion_cover: depth 10

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_job_account -G CODEWORDS=4 bnc_pkg.sv bnc_control_pkg.sv bnc_job_account.sv
read_slang -D FORMAL_PROBES --top bnc_job_account_fv bnc_pkg.sv bnc_control_pkg.sv bnc_job_account_fv.sv
hierarchy -top bnc_job_account_fv
proc
flatten
prep -top bnc_job_account_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_job_account.sv
formal/bnc_job_account_fv.sv
