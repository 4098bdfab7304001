-f rtl/front/bnc_fft.f
dv/unit/front_fft/tb_front_fft_lane.sv
dv/unit/front_fft/tb_front_fft.sv
