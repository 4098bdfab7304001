+incdir+dv/tb
-f rtl/detect/bnc_remapper.f
dv/unit/remap/tb_remap.sv
