rtl/pkg/bnc_pkg.sv
rtl/decode/bnc_decode_pkg.sv
rtl/decode/bnc_ldpc_pkg.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/decode/bnc_ldpc_code_table.sv
rtl/decode/bnc_ldpc_shifter.sv
rtl/decode/bnc_ldpc_banks.sv
rtl/decode/bnc_ldpc_issue.sv
rtl/decode/bnc_ldpc_core.sv
rtl/decode/bnc_ldpc_crc.sv
rtl/decode/bnc_ldpc_packer.sv
rtl/decode/bnc_ldpc_drain.sv
rtl/decode/bnc_ldpc_engine.sv
dv/unit/ldpc/tb_ldpc.sv
