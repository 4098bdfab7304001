module bnc_owner_map
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic        i_clk,
    input logic        i_wr_valid,
    input slot_t       i_wr_slot,
    input sc_t         i_wr_sc,
    input owner_word_t i_wr_data
);

  // one RAM per ring slot, so that later passes can read one slot while the sweep writes another
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic [OWNER_WORD_W-1:0] read_data;

    bnc_ram_1p #(
        .DEPTH  (SC_MAX),
        .WIDTH  (OWNER_WORD_W),
        .OUT_REG(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_wr_valid && i_wr_slot == slot_t'(slot)),
        .i_we   (1'b1),
        .i_addr (i_wr_sc),
        .i_wdata(i_wr_data),
        .o_rdata(read_data)
    );
  end

endmodule
