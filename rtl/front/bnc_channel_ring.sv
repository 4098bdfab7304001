module bnc_channel_ring
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_wr_valid,
    input  ring_addr_t i_wr_entry,
    input  logic [ANT_W-1:0] i_wr_antenna,
    input  chan_t [NUM_LAYERS-1:0] i_wr_data,
    input  logic i_rd_valid,
    input  ring_addr_t i_rd_entry,
    output chan_entry_t o_rd_data
);

  assign o_rd_data = '0;

endmodule
