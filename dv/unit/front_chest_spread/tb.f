-f rtl/front/bnc_chest.f
dv/unit/front_chest/tb_front_chest.sv
dv/unit/front_chest_spread/tb_front_chest_spread.sv
