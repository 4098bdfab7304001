rtl/pkg/bnc_pkg.sv
rtl/weights/bnc_weights_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
rtl/lib/bnc_lzc.sv
rtl/lib/bnc_recip_seed.sv
rtl/lib/bnc_recip.sv
rtl/weights/bnc_backsub_boundary.sv
rtl/weights/bnc_backsub_cell.sv
rtl/weights/bnc_backsub_post.sv
rtl/weights/bnc_backsub.sv
rtl/weights/bnc_weight_ring.sv
