rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
dv/unit/lib_fifo/tb_lib_fifo_lane.sv
dv/unit/lib_fifo/tb_lib_fifo.sv
