-f rtl/front/bnc_chest.f
dv/unit/front_chest_boundary/tb_front_chest_boundary.sv
