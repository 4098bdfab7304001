module bnc_cw_start
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [LLR_LANES-1:0] i_wr_valid,
    input  cw_t       [LLR_LANES-1:0] i_wr_cw,
    input  cw_start_t [LLR_LANES-1:0] i_wr_data,
    input  logic                      i_rd_valid,
    input  cw_t                       i_rd_cw,
    output cw_start_t                 o_rd_data
);

  // Two codewords can start in one cycle, one per lane, so each lane has its
  // own RAM and a bit per codeword names the RAM that holds the newest record.
  logic [NUM_CW-1:0] lane_r;
  logic read_lane_r;
  logic [LLR_LANES-1:0][START_W-1:0] read_data;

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

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      read_lane_r <= lane_r[i_rd_cw];
    end
  end

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane
    bnc_ram_1r1w #(
        .DEPTH  (NUM_CW),
        .WIDTH  (START_W),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_wr_valid[lane]),
        .i_waddr(i_wr_cw[lane]),
        .i_wdata(i_wr_data[lane]),
        .i_re   (i_rd_valid),
        .i_raddr(i_rd_cw),
        .o_rdata(read_data[lane])
    );
  end

  assign o_rd_data = read_data[read_lane_r];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid == '1 |-> i_wr_cw[0] != i_wr_cw[1]);
  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_read_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid && i_wr_valid[lane] |-> i_wr_cw[lane] != i_rd_cw);
  end

endmodule
