rtl/pkg/bnc_pkg.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
rtl/lib/bnc_rr_arbiter.sv
rtl/control/bnc_reset_copy.sv
rtl/control/bnc_dma_write.sv
rtl/control/bnc_dma_read.sv
rtl/control/bnc_dma.sv
dv/bfm/bnc_axi_mem.sv
dv/bfm/bnc_watchdog.sv
dv/unit/dma/tb_dma.sv
