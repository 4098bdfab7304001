+incdir+dv/tb
-f rtl/detect/bnc_detector.f
dv/unit/detect_pass/tb_detect_pass.sv
