rtl/pkg/bnc_pkg.sv
rtl/front/bnc_front_pkg.sv
rtl/weights/bnc_weights_pkg.sv
rtl/detect/bnc_detect_pkg.sv
rtl/decode/bnc_decode_pkg.sv
rtl/decode/bnc_ldpc_pkg.sv
rtl/lib/bnc_ram_1p.sv
rtl/lib/bnc_ram_1r1w.sv
rtl/lib/bnc_fifo.sv
rtl/lib/bnc_skid.sv
rtl/lib/bnc_reset_stage.sv
rtl/lib/bnc_cmul.sv
rtl/lib/bnc_recip_seed.sv
rtl/lib/bnc_recip.sv
rtl/lib/bnc_lzc.sv
rtl/lib/bnc_rr_arbiter.sv
rtl/front/bnc_sincos_table.sv
rtl/front/bnc_fft_delay.sv
rtl/front/bnc_fft_twiddle.sv
rtl/front/bnc_fft_stage.sv
rtl/front/bnc_fft.sv
rtl/front/bnc_ingress_antenna.sv
rtl/front/bnc_ingress_frame.sv
rtl/front/bnc_ingress_buffer.sv
rtl/front/bnc_ingress_reader.sv
rtl/front/bnc_ingress_output.sv
rtl/front/bnc_chest_zc.sv
rtl/front/bnc_chest_deficit.sv
rtl/front/bnc_chest_input.sv
rtl/front/bnc_chest_intervals.sv
rtl/front/bnc_chest_horner.sv
rtl/front/bnc_chest_bridge.sv
rtl/front/bnc_chest_taps.sv
rtl/front/bnc_chest_layers.sv
rtl/front/bnc_chest_lane.sv
rtl/front/bnc_chest_noise.sv
rtl/front/bnc_chest_interval_noise.sv
rtl/front/bnc_ingress.sv
rtl/front/bnc_symbol_store.sv
rtl/front/bnc_chest.sv
rtl/front/bnc_channel_ring.sv
rtl/weights/bnc_cordic.sv
rtl/weights/bnc_qr_sub.sv
rtl/weights/bnc_qr_rot.sv
rtl/weights/bnc_backsub_boundary.sv
rtl/weights/bnc_backsub_cell.sv
rtl/weights/bnc_backsub_post.sv
rtl/weights/bnc_gram.sv
rtl/weights/bnc_qr.sv
rtl/weights/bnc_backsub.sv
rtl/weights/bnc_weight_ring.sv
rtl/detect/bnc_detect_frames.sv
rtl/detect/bnc_detect_sequencer.sv
rtl/detect/bnc_detect_datapath.sv
rtl/detect/bnc_detect_pass.sv
rtl/detect/bnc_owner_map.sv
rtl/detect/bnc_cw_start.sv
rtl/detect/bnc_detector.sv
rtl/detect/bnc_demap_lane.sv
rtl/detect/bnc_demapper.sv
rtl/detect/bnc_remap_pkg.sv
rtl/detect/bnc_remap_codes.sv
rtl/detect/bnc_remap_starts.sv
rtl/detect/bnc_remap_divide.sv
rtl/detect/bnc_remap_setup.sv
rtl/detect/bnc_remap_walk.sv
rtl/detect/bnc_remap_soft.sv
rtl/detect/bnc_remap_output.sv
rtl/detect/bnc_remapper.sv
rtl/detect/bnc_soft_store.sv
rtl/decode/bnc_rr_pkg.sv
rtl/decode/bnc_rr_code_table.sv
rtl/decode/bnc_rr_pages.sv
rtl/decode/bnc_rr_llr_mem.sv
rtl/decode/bnc_rr_gather.sv
rtl/decode/bnc_rr_flush.sv
rtl/decode/bnc_rr_loader.sv
rtl/decode/bnc_rr_combine.sv
rtl/decode/bnc_rr_writeback.sv
rtl/decode/bnc_rate_recovery.sv
rtl/decode/bnc_ldpc_code_table.sv
rtl/decode/bnc_ldpc_shifter.sv
rtl/decode/bnc_ldpc_banks.sv
rtl/decode/bnc_ldpc_issue.sv
rtl/decode/bnc_ldpc_core.sv
rtl/decode/bnc_ldpc_crc.sv
rtl/decode/bnc_ldpc_packer.sv
rtl/decode/bnc_ldpc_drain.sv
rtl/decode/bnc_ldpc_engine.sv
rtl/control/bnc_control_pkg.sv
rtl/control/bnc_frame_table.sv
rtl/control/bnc_edf_select.sv
rtl/control/bnc_drr.sv
rtl/control/bnc_cw_table.sv
rtl/control/bnc_pass_select.sv
rtl/control/bnc_pass_control.sv
rtl/control/bnc_dispatch.sv
rtl/control/bnc_job_table.sv
rtl/control/bnc_job_account.sv
rtl/control/bnc_scheduler.sv
rtl/control/bnc_reset_copy.sv
rtl/control/bnc_host_frame.sv
rtl/control/bnc_code_shadow.sv
rtl/control/bnc_user_table.sv
rtl/control/bnc_job_check.sv
rtl/control/bnc_host.sv
rtl/control/bnc_dma_write.sv
rtl/control/bnc_dma_read.sv
rtl/control/bnc_dma.sv
rtl/top/bnc_top.sv
