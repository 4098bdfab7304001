rtl/pkg/bnc_pkg.sv
rtl/detect/bnc_detect_pkg.sv
rtl/detect/bnc_remap_pkg.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
rtl/detect/bnc_remap_codes.sv
rtl/detect/bnc_remap_starts.sv
rtl/detect/bnc_remap_divide.sv
rtl/detect/bnc_remap_setup.sv
rtl/detect/bnc_remap_walk.sv
rtl/detect/bnc_remap_soft.sv
rtl/detect/bnc_remap_output.sv
rtl/detect/bnc_remapper.sv
rtl/detect/bnc_soft_store.sv
