-f rtl/weights/bnc_backsub.f
rtl/weights/bnc_cordic.sv
rtl/weights/bnc_qr_sub.sv
rtl/weights/bnc_qr_rot.sv
rtl/weights/bnc_qr.sv
rtl/weights/bnc_gram.sv
dv/unit/weights_chain/tb_weights_chain.sv
