module bnc_backsub_cell
  import bnc_weights_pkg::*;
(
    input  logic     i_clk,
    input  partial_t i_p,
    input  x_t       i_x,
    input  cplx_t    i_r,
    output partial_t o_p
);

  localparam int PRODUCT_W = MANT_W + X_W;
  localparam int SUM_W = P_W + MANT_FRAC + 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // round off the r fraction bits and saturate
  function automatic logic signed [P_W-1:0] round_saturate(sum_t value);
    sum_t rounded;
    sum_t limit;
    sum_t half;
    limit = SUM_W'({1'b0, {(P_W - 1) {1'b1}}});
    half = '0;
    half[MANT_FRAC-1] = 1'b1;
    rounded = (value + half) >>> MANT_FRAC;
    if (rounded > limit) begin
      return limit[P_W-1:0];
    end else if (rounded < -limit - 1) begin
      return {1'b1, {(P_W - 1) {1'b0}}};
    end
    return rounded[P_W-1:0];
  endfunction

  product_t rr_xr_r;
  product_t ri_xi_r;
  product_t rr_xi_r;
  product_t ri_xr_r;
  partial_t p_r;
  sum_t sum_re_r;
  sum_t sum_im_r;
  partial_t out_r;

  // p - r x
  always_ff @(posedge i_clk) begin
    rr_xr_r <= i_r.re * i_x.re;
    ri_xi_r <= i_r.im * i_x.im;
    rr_xi_r <= i_r.re * i_x.im;
    ri_xr_r <= i_r.im * i_x.re;
    p_r <= i_p;
    sum_re_r <= (sum_t'(p_r.re) <<< MANT_FRAC) - sum_t'(rr_xr_r) + sum_t'(ri_xi_r);
    sum_im_r <= (sum_t'(p_r.im) <<< MANT_FRAC) - sum_t'(rr_xi_r) - sum_t'(ri_xr_r);
    out_r.re <= round_saturate(sum_re_r);
    out_r.im <= round_saturate(sum_im_r);
  end

  assign o_p = out_r;

endmodule
