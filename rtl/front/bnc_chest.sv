module bnc_chest
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input  logic i_pilot_valid,
    input  logic [ANT_W-1:0] i_pilot_antenna,
    input  sc_t i_pilot_sc,
    input  iq_t i_pilot_data,
    input  logic i_pilot_last,
    input  frame_cfg_t i_pilot_cfg,
    output logic o_chan_wr_valid,
    output ring_addr_t o_chan_wr_entry,
    output logic [ANT_W-1:0] o_chan_wr_antenna,
    output chan_t [NUM_LAYERS-1:0] o_chan_wr_data,
    output chan_frame_t o_chan_frame,
    input  logic i_chan_release
);

  assign o_chan_wr_valid = '0;
  assign o_chan_wr_entry = '0;
  assign o_chan_wr_antenna = '0;
  assign o_chan_wr_data = '0;
  assign o_chan_frame = '0;

endmodule
