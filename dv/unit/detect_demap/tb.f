rtl/pkg/bnc_pkg.sv
rtl/detect/bnc_detect_pkg.sv
rtl/lib/bnc_lzc.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_recip_seed.sv
rtl/lib/bnc_recip.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/detect/bnc_demap_lane.sv
rtl/detect/bnc_demapper.sv
dv/unit/detect_demap/tb_detect_demap.sv
