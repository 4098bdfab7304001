module bnc_qr_rot
  import bnc_weights_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_advance,
    input  logic signed [COEF_W-1:0] i_c,
    input  logic signed [COEF_W-1:0] i_s_re,
    input  logic signed [  COEF_W:0] i_s_diff,
    input  logic signed [  COEF_W:0] i_s_sum,
    input  cplx_t                    i_p,
    input  cplx_t                    i_q,
    input  logic signed [  MANT_W:0] i_p_sum,
    input  logic signed [  MANT_W:0] i_q_sum,
    output cplx_t                    o_p,
    output cplx_t                    o_q
);

  localparam int PRODUCT_W = COEF_W + MANT_W + 1;
  localparam int SUM_W = COEF_W + MANT_W + 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [MANT_W-1:0] mant_t;

  function automatic mant_t round_saturate(input sum_t value);
    sum_t rounded;
    sum_t out_max;
    sum_t half;
    out_max = SUM_W'({1'b0, {(MANT_W - 1) {1'b1}}});
    half = '0;
    half[COEF_FRAC-1] = 1'b1;
    rounded = (value + half) >>> COEF_FRAC;
    if (rounded > out_max) begin
      return {1'b0, {(MANT_W - 1) {1'b1}}};
    end else if (rounded < -out_max - 1) begin
      return {1'b1, {(MANT_W - 1) {1'b0}}};
    end
    return rounded[MANT_W-1:0];
  endfunction

  // three products per complex product with s, whose exact sums equal the four-product form
  product_t c_p_re_r;
  product_t c_p_im_r;
  product_t c_q_re_r;
  product_t c_q_im_r;
  product_t s_q_sum_r;
  product_t s_q_re_r;
  product_t s_q_im_r;
  product_t s_p_sum_r;
  product_t s_p_re_r;
  product_t s_p_im_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      c_p_re_r  <= i_c * i_p.re;
      c_p_im_r  <= i_c * i_p.im;
      c_q_re_r  <= i_c * i_q.re;
      c_q_im_r  <= i_c * i_q.im;
      s_q_sum_r <= i_s_re * i_q_sum;
      s_q_re_r  <= i_s_diff * i_q.re;
      s_q_im_r  <= i_s_sum * i_q.im;
      s_p_sum_r <= i_s_re * i_p_sum;
      s_p_re_r  <= i_s_sum * i_p.re;
      s_p_im_r  <= i_s_diff * i_p.im;
    end
  end

  // p' = c p + s q and q' = -conj(s) p + c q
  sum_t p_re_r;
  sum_t p_im_r;
  sum_t q_re_r;
  sum_t q_im_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      p_re_r <= sum_t'(c_p_re_r) + sum_t'(s_q_sum_r) - sum_t'(s_q_im_r);
      p_im_r <= sum_t'(c_p_im_r) + sum_t'(s_q_sum_r) + sum_t'(s_q_re_r);
      q_re_r <= sum_t'(c_q_re_r) - sum_t'(s_p_sum_r) - sum_t'(s_p_im_r);
      q_im_r <= sum_t'(c_q_im_r) - sum_t'(s_p_sum_r) + sum_t'(s_p_re_r);
    end
  end

  // round and saturate
  cplx_t p_out_r;
  cplx_t q_out_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      p_out_r.re <= round_saturate(p_re_r);
      p_out_r.im <= round_saturate(p_im_r);
      q_out_r.re <= round_saturate(q_re_r);
      q_out_r.im <= round_saturate(q_im_r);
    end
  end

  assign o_p = p_out_r;
  assign o_q = q_out_r;

endmodule
