rtl/pkg/bnc_pkg.sv
rtl/decode/bnc_decode_pkg.sv
rtl/decode/bnc_rr_pkg.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
rtl/decode/bnc_rr_code_table.sv
rtl/decode/bnc_rr_pages.sv
rtl/decode/bnc_rr_llr_mem.sv
rtl/decode/bnc_rr_gather.sv
rtl/decode/bnc_rr_flush.sv
rtl/decode/bnc_rr_loader.sv
rtl/decode/bnc_rr_combine.sv
rtl/decode/bnc_rr_writeback.sv
rtl/decode/bnc_rate_recovery.sv
dv/unit/rate_recovery/tb_rate_recovery.sv
