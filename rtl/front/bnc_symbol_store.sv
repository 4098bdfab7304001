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

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // request register, macro, slot read register, output register
  localparam int RETURN_STAGES = 3;

  logic [NUM_SLOTS-1:0][NUM_ANT-1:0][31:0] bank_rdata;

  // One request register per slot, placed beside its four macros. Each copy loads only on a
  // request to its own slot, so synthesis cannot merge the copies.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic slot_write;
    logic slot_read;
    logic request_read_r;
    logic [NUM_ANT-1:0] request_write_r;
    sc_t request_sc_r;
    iq_t request_data_r;

    assign slot_write = i_wr_valid && i_wr_slot == slot_t'(slot);
    assign slot_read  = i_rd_valid && i_rd_slot == slot_t'(slot);

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        request_read_r  <= 1'b0;
        request_write_r <= '0;
      end else begin
        request_read_r <= slot_read;
        for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
          request_write_r[antenna] <= slot_write && i_wr_antenna == ANT_W'(antenna);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (slot_write) begin
        request_sc_r   <= i_wr_sc;
        request_data_r <= i_wr_data;
      end else if (slot_read) begin
        request_sc_r <= i_rd_sc;
      end
    end

    for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_antenna
      bnc_ram_1p #(
          .DEPTH  (SC_MAX),
          .WIDTH  (32),
          .OUT_REG(1'b1)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (request_read_r || request_write_r[antenna]),
          .i_we   (request_write_r[antenna]),
          .i_addr (request_sc_r),
          .i_wdata(request_data_r),
          .o_rdata(bank_rdata[slot][antenna])
      );
    end
  end

  // slot of each read on its way back
  logic [RETURN_STAGES-1:0] return_valid_r;
  slot_t [RETURN_STAGES-1:0] return_slot_r;
  iq_t [NUM_ANT-1:0] read_data_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      return_valid_r <= '0;
    end else begin
      return_valid_r <= {return_valid_r[RETURN_STAGES-2:0], i_rd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    return_slot_r <= {return_slot_r[RETURN_STAGES-2:0], i_rd_slot};
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && return_valid_r[RETURN_STAGES-1]) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        read_data_r[antenna] <= bank_rdata[return_slot_r[RETURN_STAGES-1]][antenna];
      end
    end
  end

  assign o_rd_data = read_data_r;

  // assertions
  if (SYMBOL_RD_LATENCY != RETURN_STAGES + 1) begin : g_latency_check
    $error("bnc_symbol_store returns reads after RETURN_STAGES + 1 cycles");
  end

  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_wr_valid && i_rd_valid |-> i_wr_slot != i_rd_slot);

  assert property (@(posedge i_clk) disable iff (!rst_n) i_wr_valid |-> i_wr_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!rst_n) i_rd_valid |-> i_rd_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!rst_n) i_wr_valid |-> !$isunknown(
      {i_wr_slot, i_wr_antenna, i_wr_sc}
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n) i_rd_valid |-> !$isunknown(
      {i_rd_slot, i_rd_sc}
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !return_valid_r[RETURN_STAGES-1] |=> $stable(o_rd_data));

endmodule
