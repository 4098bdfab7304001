module bnc_demapper
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  det_beat_t i_data,
    output logic o_valid,
    input  logic i_ready,
    output llr_beat_t o_data
);

  assign o_ready = '0;
  assign o_valid = '0;
  assign o_data = '0;

endmodule
