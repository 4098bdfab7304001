module bnc_weight_ring
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_wr_valid,
    output logic o_wr_ready,
    input  weight_tag_t i_wr_tag,
    input  weight_entry_t i_wr_data,
    input  logic i_rd_valid,
    input  ring_addr_t i_rd_entry,
    output weight_entry_t o_rd_data,
    output weight_progress_t o_progress,
    input  logic i_release
);

  assign o_wr_ready = '0;
  assign o_rd_data = '0;
  assign o_progress = '0;

endmodule
