+incdir+dv/tb
-f rtl/detect/bnc_detector.f
dv/unit/detect_sweep/tb_detect_sweep.sv
