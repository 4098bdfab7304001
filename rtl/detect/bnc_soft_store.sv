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

  // one bank per layer, a word per version, slot and subcarrier
  localparam int VERSION_WORDS = NUM_SLOTS * SC_MAX;
  localparam int BANK_DEPTH = 2 * VERSION_WORDS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  function automatic bank_addr_t word_address(input logic version, input slot_t slot,
                                              input sc_t sc);
    return (version ? bank_addr_t'(VERSION_WORDS) : '0) + bank_addr_t'(slot) * bank_addr_t'(SC_MAX) +
        bank_addr_t'(sc);
  endfunction

  logic write;

  // reads take every bank, so a write waits out a read cycle
  assign o_wr_ready = i_rst_n && !i_rd_valid;
  assign write = i_wr_valid && o_wr_ready;

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_bank
    logic bank_write;
    logic bank_enable;
    bank_addr_t bank_address;

    assign bank_write = write && i_wr_layer == LAYER_W'(layer);
    assign bank_enable = (i_rst_n && i_rd_valid) || bank_write;
    assign bank_address = i_rd_valid ? word_address(
        i_rd_version[layer], i_rd_slot, i_rd_sc
    ) : word_address(
        i_wr_version, i_wr_slot, i_wr_sc
    );

    bnc_ram_1p #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  ($bits(soft_value_t)),
        .OUT_REG(1'b1)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_enable),
        .i_we   (bank_write),
        .i_addr (bank_address),
        .i_wdata(i_wr_data),
        .o_rdata(o_rd_data[layer])
    );
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !o_wr_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> i_wr_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !$isunknown(
      {i_rd_slot, i_rd_sc, i_rd_version}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> !$isunknown(
      {i_wr_slot, i_wr_sc, i_wr_layer, i_wr_version, i_wr_data}
  ));

endmodule
