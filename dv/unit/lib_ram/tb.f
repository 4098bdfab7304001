rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_ram_1r1w.sv
dv/unit/lib_ram/tb_lib_ram_lane.sv
dv/unit/lib_ram/tb_lib_ram.sv
