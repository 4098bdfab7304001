module bnc_cmul #(
    parameter int A_WIDTH = 18,
    parameter int B_WIDTH = 18,
    parameter int OUT_WIDTH = 18,
    parameter int SHIFT = 17
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic signed [A_WIDTH-1:0] i_a_re,
    input logic signed [A_WIDTH-1:0] i_a_im,
    input logic signed [B_WIDTH-1:0] i_b_re,
    input logic signed [B_WIDTH-1:0] i_b_im,
    input logic i_conj_b,
    output logic o_valid,
    output logic signed [OUT_WIDTH-1:0] o_re,
    output logic signed [OUT_WIDTH-1:0] o_im
);

  localparam int LATENCY = 2;
  localparam int PRODUCT_WIDTH = A_WIDTH + B_WIDTH;
  localparam int SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int ROUNDED_WIDTH = SUM_WIDTH - SHIFT;
  localparam int HALF_BIT = (SHIFT > 0) ? SHIFT - 1 : 0;

  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [OUT_WIDTH-1:0] out_t;

  localparam sum_t HALF = (SHIFT > 0) ? sum_t'(1) << HALF_BIT : '0;

  // the sums already carry half an output step, so rounding is a plain shift
  function automatic out_t shift_saturate(input sum_t value);
    logic signed [ROUNDED_WIDTH-1:0] rounded;
    logic signed [ROUNDED_WIDTH-1:0] out_max;
    logic signed [ROUNDED_WIDTH-1:0] out_min;

    out_max = ROUNDED_WIDTH'({1'b0, {(OUT_WIDTH - 1) {1'b1}}});
    out_min = ~out_max;
    rounded = ROUNDED_WIDTH'(value >>> SHIFT);
    if (rounded > out_max) begin
      return out_t'(out_max);
    end else if (rounded < out_min) begin
      return out_t'(out_min);
    end
    return out_t'(rounded);
  endfunction

  logic [LATENCY-1:0] valid_r;
  product_t re_re_r;
  product_t im_im_r;
  product_t re_im_r;
  product_t im_re_r;
  logic conj_r;
  sum_t sum_re;
  sum_t sum_im;
  out_t out_re_r;
  out_t out_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // products
  always_ff @(posedge i_clk) begin
    re_re_r <= product_t'(i_a_re) * product_t'(i_b_re);
    im_im_r <= product_t'(i_a_im) * product_t'(i_b_im);
    re_im_r <= product_t'(i_a_re) * product_t'(i_b_im);
    im_re_r <= product_t'(i_a_im) * product_t'(i_b_re);
    conj_r  <= i_conj_b;
  end

  // sums with the rounding constant
  always_comb begin
    if (conj_r) begin
      sum_re = sum_t'(re_re_r) + sum_t'(im_im_r) + HALF;
      sum_im = sum_t'(im_re_r) - sum_t'(re_im_r) + HALF;
    end else begin
      sum_re = sum_t'(re_re_r) - sum_t'(im_im_r) + HALF;
      sum_im = sum_t'(im_re_r) + sum_t'(re_im_r) + HALF;
    end
  end

  always_ff @(posedge i_clk) begin
    out_re_r <= shift_saturate(sum_re);
    out_im_r <= shift_saturate(sum_im);
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_re = out_re_r;
  assign o_im = out_im_r;

  // assertions
  if (OUT_WIDTH > ROUNDED_WIDTH || SHIFT < 0) begin : g_width_check
    $error("bnc_cmul needs 0 <= SHIFT <= A_WIDTH + B_WIDTH + 1 - OUT_WIDTH");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || $past(i_valid, LATENCY));

endmodule
