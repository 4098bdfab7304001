[tasks]
owner_prove
owner_bmc
owner_cover

[options]
owner_prove: mode prove
owner_prove: depth 1
owner_bmc: mode bmc
owner_bmc: depth 6
owner_cover: mode cover
owner_cover: depth 12

[engines]
owner_prove: smtbmc bitwuzla
owner_bmc: smtbmc yices
owner_cover: smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_scheduler -G CODEWORDS=4 bnc_pkg.sv bnc_ram_1r1w.sv bnc_fifo.sv bnc_reset_stage.sv bnc_control_pkg.sv bnc_frame_table.sv bnc_edf_select.sv bnc_drr.sv bnc_cw_table.sv bnc_pass_select.sv bnc_pass_control.sv bnc_dispatch.sv bnc_job_table.sv bnc_job_account.sv bnc_scheduler.sv
hierarchy -top bnc_scheduler
cutpoint bnc_scheduler/w:u_dispatch.o_* bnc_scheduler/w:u_pass_control.o_* bnc_scheduler/w:u_job_account.o_* bnc_scheduler/w:u_job_table.o_phase
opt_clean
owner_prove: read_slang -D FORMAL_PROBES -Wno-undefined-param-override --top bnc_codeword_owner_fv bnc_pkg.sv bnc_control_pkg.sv bnc_codeword_owner_fv.sv
owner_bmc: read_slang -D FORMAL_PROBES -D NO_INVARIANTS -Wno-undefined-param-override --top bnc_codeword_owner_fv bnc_pkg.sv bnc_control_pkg.sv bnc_codeword_owner_fv.sv
owner_cover: read_slang -D FORMAL_PROBES -D NO_INVARIANTS -Wno-undefined-param-override --top bnc_codeword_owner_fv bnc_pkg.sv bnc_control_pkg.sv bnc_codeword_owner_fv.sv
select -none
select -add bnc_codeword_owner_fv/w:admit %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:admit_job %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:slot %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:alloc %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:free_count %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:retire %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:retire_record %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:retire_count %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:record_new %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:start_new %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:head %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:tail %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:count %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:record_valid %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:records %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:given %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:scheduler_rst_n %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:valid %ci1 t:$buf %i
select -add bnc_codeword_owner_fv/w:job_record %ci1 t:$buf %i
delete %
select -clear
hierarchy -top bnc_codeword_owner_fv
proc
flatten
connect -nounset -set admit u_scheduler.admit
connect -nounset -set admit_job u_scheduler.admit_job
connect -nounset -set slot u_scheduler.slot
connect -nounset -set alloc u_scheduler.alloc_r
connect -nounset -set free_count u_scheduler.free_cw_r
connect -nounset -set retire u_scheduler.retire
connect -nounset -set retire_record u_scheduler.retire_record
connect -nounset -set retire_count u_scheduler.retire_cw
connect -nounset -set record_new u_scheduler.u_frame_table.admit_new
connect -nounset -set start_new u_scheduler.u_frame_table.start_new
connect -nounset -set head u_scheduler.u_frame_table.head_r
connect -nounset -set tail u_scheduler.u_frame_table.tail_r
connect -nounset -set count u_scheduler.u_frame_table.count_r
connect -nounset -set record_valid u_scheduler.u_frame_table.valid_r
connect -nounset -set records u_scheduler.u_frame_table.records_r
connect -nounset -set given u_scheduler.u_frame_table.weights_given_r
connect -nounset -set scheduler_rst_n u_scheduler.rst_n
connect -nounset -set valid u_scheduler.valid_r
connect -nounset -set job_record u_scheduler.record_r
bmuxmap
demuxmap
prep -top bnc_codeword_owner_fv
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
formal/bnc_codeword_owner_fv.sv
