[tasks]
drr_prove
drr_cover

[options]
drr_prove: mode prove
drr_prove: depth 6
drr_cover: mode cover
drr_cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_drr bnc_pkg.sv bnc_control_pkg.sv bnc_drr.sv
read_slang -D FORMAL_PROBES --top bnc_drr_fv bnc_pkg.sv bnc_control_pkg.sv bnc_drr_fv.sv
hierarchy -top bnc_drr_fv
proc
flatten
connect -set deficit u_drr.deficit_r
connect -set position u_drr.position_r
connect -set stage u_drr.stage_r
prep -top bnc_drr_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_drr.sv
formal/bnc_drr_fv.sv
