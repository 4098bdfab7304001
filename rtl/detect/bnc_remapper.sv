module bnc_remapper
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input code_write_t i_code_write,
    input logic [LLR_LANES-1:0] i_cw_start_valid,
    input cw_start_wr_t [LLR_LANES-1:0] i_cw_start,
    input logic [NUM_ENGINES-1:0] i_extrinsic_valid,
    output logic [NUM_ENGINES-1:0] o_extrinsic_ready,
    input extrinsic_beat_t [NUM_ENGINES-1:0] i_extrinsic,
    input cw_soft_t [NUM_CW-1:0] i_cw_soft,
    output logic o_soft_wr_valid,
    output slot_t o_soft_wr_slot,
    output sc_t o_soft_wr_sc,
    output logic [LAYER_W-1:0] o_soft_wr_layer,
    output logic o_soft_wr_version,
    output soft_value_t o_soft_wr_data,
    input logic i_soft_wr_ready,
    output logic o_publish_valid,
    output publish_t o_publish
);

  assign o_extrinsic_ready = '0;
  assign o_soft_wr_valid = '0;
  assign o_soft_wr_slot = '0;
  assign o_soft_wr_sc = '0;
  assign o_soft_wr_layer = '0;
  assign o_soft_wr_version = '0;
  assign o_soft_wr_data = '0;
  assign o_publish_valid = '0;
  assign o_publish = '0;

endmodule
