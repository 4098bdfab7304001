module bnc_cw_start
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [LLR_LANES-1:0] i_wr_valid,
    input cw_t       [LLR_LANES-1:0] i_wr_cw,
    input cw_start_t [LLR_LANES-1:0] i_wr_data
);

  // Two codewords can start in one cycle, one per lane, so each lane has its
  // own RAM and a bit per codeword names the RAM that holds the newest record.
  logic [NUM_CW-1:0] lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
    end else begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (i_wr_valid[lane]) begin
          lane_r[i_wr_cw[lane]] <= lane[0];
        end
      end
    end
  end

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane
    logic [START_W-1:0] read_data;

    bnc_ram_1r1w #(
        .DEPTH  (NUM_CW),
        .WIDTH  (START_W),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_wr_valid[lane]),
        .i_waddr(i_wr_cw[lane]),
        .i_wdata(i_wr_data[lane]),
        .i_re   (1'b0),
        .i_raddr('0),
        .o_rdata(read_data)
    );
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid == '1 |-> i_wr_cw[0] != i_wr_cw[1]);

endmodule
