rtl/lib/bnc_lzc.sv
rtl/lib/bnc_recip_seed.sv
rtl/lib/bnc_recip.sv
dv/unit/lib_recip/tb_lib_recip_lzc.sv
dv/unit/lib_recip/tb_lib_recip.sv
