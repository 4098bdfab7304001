module bnc_fakeregfile_model #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input logic wclk,
    input logic wen_in,
    input logic [$clog2(DEPTH)-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // a set mask bit writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the row being written returns the old row, and the output holds
  // until the next read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
