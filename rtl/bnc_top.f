rtl/pkg/bnc_pkg.sv
rtl/weights/bnc_weights_pkg.sv
rtl/detect/bnc_detect_pkg.sv
rtl/decode/bnc_decode_pkg.sv
rtl/front/bnc_ingress.sv
rtl/front/bnc_symbol_store.sv
rtl/front/bnc_chest.sv
rtl/front/bnc_channel_ring.sv
rtl/weights/bnc_gram.sv
rtl/weights/bnc_qr.sv
rtl/weights/bnc_backsub.sv
rtl/weights/bnc_weight_ring.sv
rtl/detect/bnc_detector.sv
rtl/detect/bnc_demapper.sv
rtl/detect/bnc_remapper.sv
rtl/detect/bnc_soft_store.sv
rtl/decode/bnc_rate_recovery.sv
rtl/decode/bnc_ldpc_engine.sv
rtl/control/bnc_scheduler.sv
rtl/control/bnc_host.sv
rtl/control/bnc_dma.sv
rtl/top/bnc_top.sv
