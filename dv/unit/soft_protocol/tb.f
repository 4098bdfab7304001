+incdir+dv/tb
-f rtl/detect/bnc_remapper.f
dv/unit/soft_protocol/tb_soft_protocol.sv
