rtl/pkg/bnc_pkg.sv
rtl/front/bnc_front_pkg.sv
rtl/lib/bnc_ram_1p.sv
rtl/front/bnc_sincos_table.sv
rtl/front/bnc_fft_delay.sv
rtl/front/bnc_fft_twiddle.sv
rtl/front/bnc_fft_stage.sv
rtl/front/bnc_fft.sv
