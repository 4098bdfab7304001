rtl/pkg/bnc_pkg.sv
rtl/weights/bnc_weights_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_fifo.sv
rtl/weights/bnc_cordic.sv
rtl/weights/bnc_qr_sub.sv
rtl/weights/bnc_qr_rot.sv
rtl/weights/bnc_qr.sv
dv/unit/weights_qr/tb_weights_qr.sv
