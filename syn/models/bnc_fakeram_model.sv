module bnc_fakeram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [$clog2(DEPTH)-1:0] addr_in,
    input logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // the output changes only on a read and holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
