module bnc_fft_twiddle #(
    parameter int WIDTH = 20,
    parameter int OUT_W = WIDTH,
    parameter int SHIFT = 14,
    parameter int TAG_W = 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic        [TAG_W-1:0] i_tag,
    input  logic signed [WIDTH-1:0] i_re,
    input  logic signed [WIDTH-1:0] i_im,
    input  logic        [     11:0] i_alpha,
    output logic        [TAG_W-1:0] o_tag,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int LATENCY = 4;
  localparam int TABLE_W = 15;
  localparam int OCTANT = 512;
  localparam int PRODUCT_W = WIDTH + TABLE_W + 1;
  localparam int SUM_W = PRODUCT_W + 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [OUT_W-1:0] out_t;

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
  logic [1:0][WIDTH-1:0] re_r;
  logic [1:0][WIDTH-1:0] im_r;
  logic [9:0] beta;
  logic [9:0] index_r;
  logic [1:0] quadrant_r;
  logic [1:0] quadrant_table_r;
  logic [1:0] quadrant_product_r;
  logic upper_r;
  logic [TABLE_W-1:0] table_cosine;
  logic [TABLE_W-1:0] table_sine;
  logic [TABLE_W-1:0] first_r;
  logic [TABLE_W-1:0] second_r;
  product_t data_re;
  product_t data_im;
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

  // tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= {tag_r[LATENCY-2:0], i_tag};
    end
  end

  // octant fold
  assign beta = i_alpha[9:0];

  always_ff @(posedge i_clk) begin
    upper_r <= beta > 10'(OCTANT);
    index_r <= (beta > 10'(OCTANT)) ? 10'(1024 - int'(beta)) : beta;
    quadrant_r <= i_alpha[11:10];
    re_r <= {re_r[0], i_re};
    im_r <= {im_r[0], i_im};
  end

  // table
  bnc_sincos_table u_table (
      .i_index (index_r),
      .o_cosine(table_cosine),
      .o_sine  (table_sine)
  );

  always_ff @(posedge i_clk) begin
    first_r <= upper_r ? table_sine : table_cosine;
    second_r <= upper_r ? table_cosine : table_sine;
    quadrant_table_r <= quadrant_r;
  end

  // products, quadrants 1 and 3 swap the two table values
  assign data_re = product_t'($signed(re_r[1]));
  assign data_im = product_t'($signed(im_r[1]));

  always_ff @(posedge i_clk) begin
    if (quadrant_table_r[0]) begin
      re_first_r  <= data_re * product_t'(second_r);
      im_second_r <= data_im * product_t'(first_r);
      im_first_r  <= data_im * product_t'(second_r);
      re_second_r <= data_re * product_t'(first_r);
    end else begin
      re_first_r  <= data_re * product_t'(first_r);
      im_second_r <= data_im * product_t'(second_r);
      im_first_r  <= data_im * product_t'(first_r);
      re_second_r <= data_re * product_t'(second_r);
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

  assign o_tag = tag_r[LATENCY-1];
  assign o_re  = out_re_r;
  assign o_im  = out_im_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= 10'(OCTANT));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_r <= TABLE_W'(16384) &&
      second_r <= TABLE_W'(16384));

endmodule
