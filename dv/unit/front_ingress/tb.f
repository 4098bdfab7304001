-f rtl/front/bnc_chest.f
rtl/front/bnc_ingress_antenna.sv
rtl/front/bnc_ingress_frame.sv
rtl/front/bnc_ingress_buffer.sv
rtl/front/bnc_ingress_reader.sv
rtl/front/bnc_ingress_output.sv
rtl/front/bnc_ingress.sv
rtl/front/bnc_symbol_store.sv
dv/bfm/bnc_ant_driver.sv
dv/unit/front_ingress/tb_front_ingress.sv
