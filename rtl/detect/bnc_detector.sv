module bnc_detector
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  frame_event_t i_event,
    input  weight_progress_t i_weight_progress,
    input  job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input  cw_soft_t [NUM_CW-1:0] i_cw_soft,
    input  logic i_pass_valid,
    output logic o_pass_ready,
    input  pass_cmd_t i_pass,
    output logic o_sym_rd_valid,
    output slot_t o_sym_rd_slot,
    output sc_t o_sym_rd_sc,
    input  iq_t [NUM_ANT-1:0] i_sym_rd_data,
    output logic o_weight_rd_valid,
    output ring_addr_t o_weight_rd_entry,
    input  weight_entry_t i_weight_rd_data,
    output logic o_soft_rd_valid,
    output slot_t o_soft_rd_slot,
    output sc_t o_soft_rd_sc,
    output logic [NUM_LAYERS-1:0] o_soft_rd_version,
    input  soft_value_t [NUM_LAYERS-1:0] i_soft_rd_data,
    output logic o_det_valid,
    input  logic i_det_ready,
    output det_beat_t o_det_data,
    output logic o_sweep_done_valid,
    output sweep_done_t o_sweep_done
);

  assign o_pass_ready = '0;
  assign o_sym_rd_valid = '0;
  assign o_sym_rd_slot = '0;
  assign o_sym_rd_sc = '0;
  assign o_weight_rd_valid = '0;
  assign o_weight_rd_entry = '0;
  assign o_soft_rd_valid = '0;
  assign o_soft_rd_slot = '0;
  assign o_soft_rd_sc = '0;
  assign o_soft_rd_version = '0;
  assign o_det_valid = '0;
  assign o_det_data = '0;
  assign o_sweep_done_valid = '0;
  assign o_sweep_done = '0;

endmodule
