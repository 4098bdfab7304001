module bnc_owner_map
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_wr_valid,
    input  slot_t       i_wr_slot,
    input  sc_t         i_wr_sc,
    input  owner_word_t i_wr_data,
    input  logic        i_rd_valid,
    input  slot_t       i_rd_slot,
    input  sc_t         i_rd_sc,
    output owner_word_t o_rd_data
);

  slot_t read_slot_r;
  logic [NUM_SLOTS-1:0][OWNER_WORD_W-1:0] read_data;

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      read_slot_r <= i_rd_slot;
    end
  end

  // one RAM per ring slot, so that later passes read one slot while the sweep writes another
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic write;
    logic read;

    assign write = i_wr_valid && i_wr_slot == slot_t'(slot);
    assign read  = i_rd_valid && i_rd_slot == slot_t'(slot);

    bnc_ram_1p #(
        .DEPTH  (SC_MAX),
        .WIDTH  (OWNER_WORD_W),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? i_wr_sc : i_rd_sc),
        .i_wdata(i_wr_data),
        .o_rdata(read_data[slot])
    );
  end

  assign o_rd_data = read_data[read_slot_r];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_valid && i_rd_valid && i_wr_slot == i_rd_slot));

endmodule
