module bnc_fft_twiddle
  import bnc_front_pkg::*;
#(
    parameter int WIDTH = 20,
    parameter int OUT_W = WIDTH,
    parameter int SHIFT = 14,
    parameter int TAG_W = 2,
    parameter int ANGLE_BITS = ANGLE_W,
    parameter int LANES = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [TAG_W-1:0]                 i_tag,
    input  logic [LANES-1:0][     WIDTH-1:0] i_re,
    input  logic [LANES-1:0][     WIDTH-1:0] i_im,
    input  logic [LANES-1:0][ANGLE_BITS-1:0] i_alpha,
    output logic [TAG_W-1:0]                 o_tag,
    output logic [LANES-1:0][     OUT_W-1:0] o_re,
    output logic [LANES-1:0][     OUT_W-1:0] o_im
);

  localparam int LATENCY = 4;
  localparam int TABLE_W = 15;
  localparam int BETA_W = ANGLE_BITS - 2;
  localparam int OCTANT = 2 ** (ANGLE_BITS - 3);
  localparam int PRODUCT_W = WIDTH + TABLE_W + 1;
  localparam int SUM_W = PRODUCT_W + 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [OUT_W-1:0] out_t;
  typedef logic signed [TABLE_W:0] factor_t;

  function automatic out_t round_saturate(input sum_t value);
    sum_t shifted;
    shifted = (value + (sum_t'(1) <<< (SHIFT - 1))) >>> SHIFT;
    if (shifted > sum_t'(2 ** (OUT_W - 1) - 1)) begin
      return out_t'(2 ** (OUT_W - 1) - 1);
    end else if (shifted < -sum_t'(2 ** (OUT_W - 1))) begin
      return out_t'(-(2 ** (OUT_W - 1)));
    end
    return out_t'(shifted);
  endfunction

  logic [LATENCY-1:0][TAG_W-1:0] tag_r;
  logic [BETA_W-1:0] beta;
  logic [BETA_W-1:0] index_r;
  logic upper_r;
  logic [TABLE_W-1:0] table_cosine;
  logic [TABLE_W-1:0] table_sine;
  factor_t first_r;
  factor_t second_r;

  // tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= {tag_r[LATENCY-2:0], i_tag};
    end
  end

  // octant fold, one table for every lane
  assign beta = i_alpha[0][BETA_W-1:0];

  always_ff @(posedge i_clk) begin
    upper_r <= beta > BETA_W'(OCTANT);
    index_r <= (beta > BETA_W'(OCTANT)) ? BETA_W'(2 * OCTANT - int'(beta)) : beta;
  end

  bnc_sincos_table #(
      .ANGLE_BITS(ANGLE_BITS)
  ) u_table (
      .i_index (index_r),
      .o_cosine(table_cosine),
      .o_sine  (table_sine)
  );

  always_ff @(posedge i_clk) begin
    first_r  <= {1'b0, upper_r ? table_sine : table_cosine};
    second_r <= {1'b0, upper_r ? table_cosine : table_sine};
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [1:0][WIDTH-1:0] re_r;
    logic [1:0][WIDTH-1:0] im_r;
    logic [1:0] quadrant_r;
    logic [1:0] quadrant_table_r;
    logic [1:0] quadrant_product_r;
    product_t re_first_r;
    product_t im_second_r;
    product_t im_first_r;
    product_t re_second_r;
    logic negate_first;
    logic negate_second;
    sum_t sum_re;
    sum_t sum_im;
    out_t out_re_r;
    out_t out_im_r;

    always_ff @(posedge i_clk) begin
      quadrant_r <= i_alpha[lane][ANGLE_BITS-1-:2];
      quadrant_table_r <= quadrant_r;
      re_r <= {re_r[0], i_re[lane]};
      im_r <= {im_r[0], i_im[lane]};
    end

    // products, quadrants 1 and 3 swap the two table values
    always_ff @(posedge i_clk) begin
      if (quadrant_table_r[0]) begin
        re_first_r  <= $signed(re_r[1]) * second_r;
        im_second_r <= $signed(im_r[1]) * first_r;
        im_first_r  <= $signed(im_r[1]) * second_r;
        re_second_r <= $signed(re_r[1]) * first_r;
      end else begin
        re_first_r  <= $signed(re_r[1]) * first_r;
        im_second_r <= $signed(im_r[1]) * second_r;
        im_first_r  <= $signed(im_r[1]) * first_r;
        re_second_r <= $signed(re_r[1]) * second_r;
      end
      quadrant_product_r <= quadrant_table_r;
    end

    // signs of C and S by quadrant: (+,+) (-,+) (-,-) (+,-)
    assign negate_first  = quadrant_product_r[1] ^ quadrant_product_r[0];
    assign negate_second = quadrant_product_r[1];

    always_comb begin
      sum_re = (negate_first ? -sum_t'(re_first_r) : sum_t'(re_first_r)) +
          (negate_second ? -sum_t'(im_second_r) : sum_t'(im_second_r));
      sum_im = (negate_first ? -sum_t'(im_first_r) : sum_t'(im_first_r)) -
          (negate_second ? -sum_t'(re_second_r) : sum_t'(re_second_r));
    end

    always_ff @(posedge i_clk) begin
      out_re_r <= round_saturate(sum_re);
      out_im_r <= round_saturate(sum_im);
    end

    assign o_re[lane] = out_re_r;
    assign o_im[lane] = out_im_r;
  end

  assign o_tag = tag_r[LATENCY-1];

  // assertions
  if (ANGLE_BITS < 3 || ANGLE_BITS > ANGLE_W) begin : g_angle_check
    $error("bnc_fft_twiddle resolves 8 to 4096 angles");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= BETA_W'(OCTANT));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_r <= factor_t'(16384) &&
      second_r <= factor_t'(16384) && first_r >= 0 && second_r >= 0);

  // lanes share the table, so their angles differ by whole quarter turns only
  for (genvar lane = 1; lane < LANES; lane++) begin : g_quarter_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tag[TAG_W-1] |-> i_alpha[lane][BETA_W-1:0] == beta);
  end

endmodule
