rtl/lib/bnc_cmul.sv
dv/unit/lib_cmul/tb_lib_cmul_lane.sv
dv/unit/lib_cmul/tb_lib_cmul.sv
