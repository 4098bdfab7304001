module bnc_soft_store
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    output logic o_wr_ready,
    input slot_t i_wr_slot,
    input sc_t i_wr_sc,
    input logic [LAYER_W-1:0] i_wr_layer,
    input logic i_wr_version,
    input soft_value_t i_wr_data,
    input logic i_rd_valid,
    input slot_t i_rd_slot,
    input sc_t i_rd_sc,
    input logic [NUM_LAYERS-1:0] i_rd_version,
    output soft_value_t [NUM_LAYERS-1:0] o_rd_data
);

  assign o_rd_data  = '0;
  assign o_wr_ready = 1'b0;

endmodule
