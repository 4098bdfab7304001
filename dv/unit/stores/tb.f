rtl/pkg/bnc_pkg.sv
rtl/detect/bnc_detect_pkg.sv
rtl/weights/bnc_weights_pkg.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/front/bnc_symbol_store.sv
rtl/detect/bnc_soft_store.sv
rtl/weights/bnc_weight_ring.sv
dv/unit/stores/tb_stores.sv
