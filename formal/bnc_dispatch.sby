[tasks]
dispatch_prove
dispatch_cover

[options]
dispatch_prove: mode prove
dispatch_prove: depth 6
dispatch_cover: mode cover
dispatch_cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_dispatch -G CODEWORDS=4 bnc_pkg.sv bnc_control_pkg.sv bnc_ram_1r1w.sv bnc_fifo.sv bnc_edf_select.sv bnc_dispatch.sv
read_slang -D FORMAL_PROBES -Wno-undefined-param-override --top bnc_dispatch_fv bnc_pkg.sv bnc_control_pkg.sv bnc_dispatch_fv.sv
hierarchy -top bnc_dispatch_fv
proc
flatten
connect -set state u_dispatch.state_r
connect -set decode_valid_reg u_dispatch.decode_valid_r
connect -set queue_ready u_dispatch.queue_ready
connect -set select_valid u_dispatch.select_valid
connect -set select_job u_dispatch.select_job
cutpoint bnc_dispatch_fv/u_dispatch.param_read
cutpoint t:$mul
prep -top bnc_dispatch_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/control/bnc_edf_select.sv
rtl/control/bnc_dispatch.sv
formal/bnc_dispatch_fv.sv
