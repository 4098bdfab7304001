module bnc_channel_ring
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [CHEST_LANES-1:0] i_wr_valid,
    input ring_addr_t [CHEST_LANES-1:0] i_wr_entry,
    input logic [CHEST_LANES-1:0][ANT_W-1:0] i_wr_antenna,
    input chan_t [CHEST_LANES-1:0][NUM_LAYERS-1:0] i_wr_data,
    input logic i_noise_wr_valid,
    input ring_addr_t i_noise_wr_entry,
    input logic [NOISE_VAR_W-1:0] i_noise_wr_data,
    input logic i_rd_valid,
    input ring_addr_t i_rd_entry,
    output chan_entry_t o_rd_data,
    output logic [NOISE_VAR_W-1:0] o_rd_noise_var
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // one bank per antenna and layer, antenna a written by port a mod 2; reads and writes meet in any cycle
  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_antenna
    localparam int PORT = antenna % CHEST_LANES;

    for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
      bnc_ram_1r1w #(
          .DEPTH  (RING_ENTRIES),
          .WIDTH  (2 * CHAN_W),
          .OUT_REG(1'b1)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (i_wr_valid[PORT] && i_wr_antenna[PORT] == ANT_W'(antenna)),
          .i_waddr(i_wr_entry[PORT]),
          .i_wdata(i_wr_data[PORT][layer]),
          .i_re   (i_rd_valid),
          .i_raddr(i_rd_entry),
          .o_rdata(o_rd_data[antenna][layer])
      );
    end
  end

  // noise variance of each entry's interval
  bnc_ram_1r1w #(
      .DEPTH  (RING_ENTRIES),
      .WIDTH  (NOISE_VAR_W),
      .OUT_REG(1'b1)
  ) u_noise (
      .i_clk  (i_clk),
      .i_we   (i_noise_wr_valid),
      .i_waddr(i_noise_wr_entry),
      .i_wdata(i_noise_wr_data),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_entry),
      .o_rdata(o_rd_noise_var)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_noise_wr_valid |-> i_noise_wr_entry < RING_W'(RING_ENTRIES));

  for (genvar port = 0; port < CHEST_LANES; port++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!rst_n)
        i_wr_valid[port] |-> i_wr_entry[port] < RING_W'(RING_ENTRIES));

    assert property (@(posedge i_clk) disable iff (!rst_n)
        i_wr_valid[port] |-> int'(i_wr_antenna[port]) % CHEST_LANES == port);
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) i_rd_valid |-> i_rd_entry < RING_W'(RING_ENTRIES));

endmodule
