module bnc_symbol_store
  import bnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    input slot_t i_wr_slot,
    input logic [ANT_W-1:0] i_wr_antenna,
    input sc_t i_wr_sc,
    input iq_t i_wr_data,
    input logic i_rd_valid,
    input slot_t i_rd_slot,
    input sc_t i_rd_sc,
    output iq_t [NUM_ANT-1:0] o_rd_data
);

  logic [NUM_SLOTS-1:0][NUM_ANT-1:0][31:0] bank_rdata;
  slot_t read_slot_r;
  iq_t [NUM_ANT-1:0] read_data_r;

  // one bank per slot and antenna
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_antenna
      logic write;
      logic read;

      assign write = i_wr_valid && i_wr_slot == slot_t'(slot) && i_wr_antenna == ANT_W'(antenna);
      assign read  = i_rd_valid && i_rd_slot == slot_t'(slot);

      bnc_ram_1p #(
          .DEPTH  (SC_MAX),
          .WIDTH  (32),
          .OUT_REG(1'b0)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (write || read),
          .i_we   (write),
          .i_addr (write ? i_wr_sc : i_rd_sc),
          .i_wdata(i_wr_data),
          .o_rdata(bank_rdata[slot][antenna])
      );
    end
  end

  // slot select after the RAM, then the output register
  always_ff @(posedge i_clk) begin
    read_slot_r <= i_rd_slot;
    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      read_data_r[antenna] <= bank_rdata[read_slot_r][antenna];
    end
  end

  assign o_rd_data = read_data_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && i_rd_valid |-> i_wr_slot != i_rd_slot);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_sc < SC_W'(SC_MAX));

endmodule
