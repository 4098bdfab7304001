rtl/lib/bnc_rr_arbiter.sv
dv/unit/lib_arbiter/tb_lib_arbiter_lane.sv
dv/unit/lib_arbiter/tb_lib_arbiter.sv
