module bnc_fft_delay_miter #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 44,
    parameter int TAG_W = 2,
    parameter int RAM_MIN_DEPTH = 64
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [TAG_W-1:0] i_tag,
    input logic [WIDTH-1:0] i_data
);

  localparam int AGE_W = $clog2(DEPTH + 1);
  localparam int VALID_BIT = TAG_W - 1;

  logic [TAG_W-1:0] product_tag;
  logic [WIDTH-1:0] product_data;
  logic [TAG_W-1:0] mutant_tag;
  logic [WIDTH-1:0] mutant_data;

  bnc_fft_delay #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .TAG_W        (TAG_W),
      .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
  ) u_product (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (i_tag),
      .i_data (i_data),
      .o_tag  (product_tag),
      .o_data (product_data)
  );

  bnc_fft_delay_mutant #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .TAG_W        (TAG_W),
      .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
  ) u_mutant (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (i_tag),
      .i_data (i_data),
      .o_tag  (mutant_tag),
      .o_data (mutant_data)
  );

  // The first cycle is a reset cycle, and everything else starts at any value.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // cycles since reset, up to DEPTH
  logic [AGE_W-1:0] age_r;
  logic filled;

  assign filled = age_r == AGE_W'(DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (!filled) begin
      age_r <= age_r + 1'b1;
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (started_r) begin
      assert (product_tag == mutant_tag);
      assert (!filled || product_data == mutant_data);
      assert (!product_tag[VALID_BIT] || product_data == mutant_data);
    end
  end

  // strengthening invariants
  always_comb begin
    if (started_r) begin
      assert (age_r <= AGE_W'(DEPTH));
      assert (u_product.g_ram.fill_r == age_r);
    end
  end

`ifndef FORMAL
  // the same properties in simulation
  assert property (@(posedge i_clk) started_r |-> product_tag == mutant_tag);
  assert property (@(posedge i_clk) started_r && filled |-> product_data == mutant_data);
  assert property (@(posedge i_clk) started_r && product_tag[VALID_BIT] |-> product_data == mutant_data);
`endif

endmodule
