+define+BNC_ASAP7_MACROS
rtl/lib/bnc_ram_macro_pkg.sv
rtl/lib/bnc_ram_fakeram.sv
rtl/lib/bnc_ram_fakeregfile.sv
rtl/lib/bnc_ram_1p_macros.sv
rtl/lib/bnc_ram_1r1w_macros.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_ram_1r1w.sv
-f syn/models.f
dv/unit/lib_ram/tb_lib_ram_lane.sv
dv/unit/lib_ram_macros/tb_lib_ram_macros.sv
