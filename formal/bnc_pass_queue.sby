[tasks]
queue_prove
queue_cover

[options]
queue_prove: mode prove
queue_prove: depth 3
queue_cover: mode cover
queue_cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top bnc_dispatch -G CODEWORDS=4 bnc_pkg.sv bnc_control_pkg.sv bnc_ram_1r1w.sv bnc_fifo.sv bnc_edf_select.sv bnc_dispatch.sv
hierarchy -top bnc_dispatch
proc
memory -nomap -nordff
memory_map
read_slang -D FORMAL_PROBES -Wno-undefined-param-override --top bnc_pass_queue_fv bnc_pkg.sv bnc_control_pkg.sv bnc_pass_queue_fv.sv
hierarchy -top bnc_pass_queue_fv
proc
flatten
cd bnc_pass_queue_fv
rename u_dispatch.u_queue.g_registers.storage[0] queue_storage_0
rename u_dispatch.u_queue.g_registers.storage[1] queue_storage_1
rename u_dispatch.u_queue.g_registers.storage[2] queue_storage_2
rename u_dispatch.u_queue.g_registers.storage[3] queue_storage_3
cd ..
connect -set state u_dispatch.state_r
connect -set decode_valid_reg u_dispatch.decode_valid_r
connect -set from_queue u_dispatch.from_queue_r
connect -set decode_queue u_dispatch.decode_queue_r
connect -set queue_ready u_dispatch.queue_ready
connect -set held_job u_dispatch.job_r
connect -set held_cw u_dispatch.cw_r
connect -set held_pass u_dispatch.pass_r
connect -set count u_dispatch.u_queue.count_r
connect -set push_ready_reg u_dispatch.u_queue.push_ready_r
connect -set pop_valid_reg u_dispatch.u_queue.pop_valid_r
connect -set write_pointer u_dispatch.u_queue.g_registers.write_pointer_r
connect -set read_pointer u_dispatch.u_queue.g_registers.read_pointer_r
connect -set storage_0 queue_storage_0
connect -set storage_1 queue_storage_1
connect -set storage_2 queue_storage_2
connect -set storage_3 queue_storage_3
cutpoint bnc_pass_queue_fv/u_dispatch.param_read
cutpoint t:$mul
prep -top bnc_pass_queue_fv
setundef -zero -init

[files]
rtl/pkg/bnc_pkg.sv
rtl/control/bnc_control_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/control/bnc_edf_select.sv
rtl/control/bnc_dispatch.sv
formal/bnc_pass_queue_fv.sv
