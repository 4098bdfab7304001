module bnc_qr
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  qr_in_t i_data,
    output logic o_valid,
    input  logic i_ready,
    output qr_out_t o_data
);

  assign o_ready = '0;
  assign o_valid = '0;
  assign o_data = '0;

endmodule
