module bnc_symbol_store
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_wr_valid,
    input  slot_t i_wr_slot,
    input  logic [ANT_W-1:0] i_wr_antenna,
    input  sc_t i_wr_sc,
    input  iq_t i_wr_data,
    input  logic i_rd_valid,
    input  slot_t i_rd_slot,
    input  sc_t i_rd_sc,
    output iq_t [NUM_ANT-1:0] o_rd_data
);

  assign o_rd_data = '0;

endmodule
