[tasks]
drr_prove
drr_cover

[options]
drr_prove: mode prove
drr_prove: depth 2
drr_cover: mode cover
drr_cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_drr bnc_pkg.sv bnc_control_pkg.sv bnc_drr.sv
read_slang -D FORMAL_PROBES --top bnc_drr_fv bnc_pkg.sv bnc_control_pkg.sv bnc_drr_fv.sv
select -none
select -add bnc_drr_fv/w:deficit %ci1 t:$buf %i
select -add bnc_drr_fv/w:position %ci1 t:$buf %i
select -add bnc_drr_fv/w:stage %ci1 t:$buf %i
select -add bnc_drr_fv/w:eligible %ci1 t:$buf %i
select -add bnc_drr_fv/w:weighted %ci1 t:$buf %i
select -add bnc_drr_fv/w:taken_weight %ci1 t:$buf %i
select -add bnc_drr_fv/w:rounds %ci1 t:$buf %i
select -add bnc_drr_fv/w:win_valid %ci1 t:$buf %i
select -add bnc_drr_fv/w:win_user %ci1 t:$buf %i
select -add bnc_drr_fv/w:win_offset %ci1 t:$buf %i
select -add bnc_drr_fv/w:win_rounds %ci1 t:$buf %i
select -add bnc_drr_fv/w:held %ci1 t:$buf %i
select -add bnc_drr_fv/w:held_deficit %ci1 t:$buf %i
select -add bnc_drr_fv/w:held_position %ci1 t:$buf %i
delete %
select -clear
hierarchy -top bnc_drr_fv
proc
flatten
connect -nounset -set deficit u_drr.deficit_r
connect -nounset -set position u_drr.position_r
connect -nounset -set stage u_drr.stage_r
connect -nounset -set eligible u_drr.eligible_r
connect -nounset -set weighted u_drr.weighted_r
connect -nounset -set taken_weight u_drr.weight_r
connect -nounset -set rounds u_drr.rounds_r
connect -nounset -set win_valid u_drr.win_valid_r
connect -nounset -set win_user u_drr.win_user_r
connect -nounset -set win_offset u_drr.win_offset_r
connect -nounset -set win_rounds u_drr.win_rounds_r
connect -nounset -set held u_drr.held_r
connect -nounset -set held_deficit u_drr.held_deficit_r
connect -nounset -set held_position u_drr.held_position_r
prep -top bnc_drr_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_drr.sv
formal/bnc_drr_fv.sv
