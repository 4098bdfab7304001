-f rtl/front/bnc_fft.f
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_fifo.sv
rtl/front/bnc_chest_zc.sv
rtl/front/bnc_chest_deficit.sv
rtl/front/bnc_chest_input.sv
rtl/front/bnc_chest_intervals.sv
rtl/front/bnc_chest_horner.sv
rtl/front/bnc_chest_bridge.sv
rtl/front/bnc_chest_taps.sv
rtl/front/bnc_chest_layers.sv
rtl/front/bnc_chest_lane.sv
rtl/front/bnc_chest_noise.sv
rtl/front/bnc_chest_interval_noise.sv
rtl/front/bnc_chest.sv
rtl/front/bnc_channel_ring.sv
