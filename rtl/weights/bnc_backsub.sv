module bnc_backsub
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_qr_valid,
    output logic o_qr_ready,
    input  qr_out_t i_qr_data,
    input  logic i_h_valid,
    output logic o_h_ready,
    input  h_pass_t i_h_data,
    output logic o_wr_valid,
    input  logic i_wr_ready,
    output weight_tag_t o_wr_tag,
    output weight_entry_t o_wr_data
);

  assign o_qr_ready = '0;
  assign o_h_ready = '0;
  assign o_wr_valid = '0;
  assign o_wr_tag = '0;
  assign o_wr_data = '0;

endmodule
