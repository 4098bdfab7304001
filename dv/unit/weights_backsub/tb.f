-f rtl/weights/bnc_backsub.f
dv/unit/weights_backsub/tb_weights_backsub.sv
