rtl/pkg/bnc_pkg.sv
rtl/detect/bnc_detect_pkg.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/detect/bnc_detect_frames.sv
rtl/detect/bnc_detect_sequencer.sv
rtl/detect/bnc_owner_map.sv
rtl/detect/bnc_cw_start.sv
rtl/detect/bnc_detect_datapath.sv
rtl/detect/bnc_detect_pass.sv
rtl/detect/bnc_detector.sv
