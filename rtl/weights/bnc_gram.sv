module bnc_gram
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  chan_frame_t i_chan_frame,
    output logic o_chan_rd_valid,
    output ring_addr_t o_chan_rd_entry,
    input  chan_entry_t i_chan_rd_data,
    output logic o_chan_release,
    input  logic [15:0] i_noise_floor,
    output logic o_qr_valid,
    input  logic i_qr_ready,
    output qr_in_t o_qr_data,
    output logic o_h_valid,
    input  logic i_h_ready,
    output h_pass_t o_h_data
);

  assign o_chan_rd_valid = '0;
  assign o_chan_rd_entry = '0;
  assign o_chan_release = '0;
  assign o_qr_valid = '0;
  assign o_qr_data = '0;
  assign o_h_valid = '0;
  assign o_h_data = '0;

endmodule
