[tasks]
unique_prove
unique_cover

[options]
unique_prove: mode prove
unique_prove: depth 3
unique_cover: mode cover
unique_cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_job_table bnc_pkg.sv bnc_control_pkg.sv bnc_job_table.sv
read_slang --ignore-assertions --top bnc_job_account -G CODEWORDS=4 bnc_pkg.sv bnc_control_pkg.sv bnc_job_account.sv
read_slang -D FORMAL_PROBES -Wno-undefined-param-override --top bnc_completion_fv bnc_pkg.sv bnc_control_pkg.sv bnc_completion_fv.sv
hierarchy -top bnc_completion_fv
proc
flatten
prep -top bnc_completion_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_job_table.sv
rtl/control/bnc_job_account.sv
formal/bnc_completion_fv.sv
