rtl/lib/bnc_ram_macro_pkg.sv
rtl/lib/bnc_ram_fakeram.sv
rtl/lib/bnc_ram_fakeregfile.sv
rtl/lib/bnc_ram_1p_macros.sv
rtl/lib/bnc_ram_1r1w_macros.sv
