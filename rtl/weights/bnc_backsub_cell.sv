module bnc_backsub_cell
  import bnc_weights_pkg::*;
(
    input  logic     i_clk,
    input  partial_t i_p,
    input  x_t       i_x,
    input  cplx_t    i_r,
    output partial_t o_p
);

  localparam int X_LOW_W = X_W / 2;
  localparam int PRODUCT_W = MANT_W + X_W - X_LOW_W + 1;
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

  logic signed [X_W-X_LOW_W-1:0] x_high_re;
  logic signed [X_W-X_LOW_W-1:0] x_high_im;
  logic signed [X_LOW_W:0] x_low_re;
  logic signed [X_LOW_W:0] x_low_im;
  product_t rr_xr_r[2];
  product_t ri_xi_r[2];
  product_t rr_xi_r[2];
  product_t ri_xr_r[2];
  partial_t p_r;
  sum_t sum_re_r;
  sum_t sum_im_r;
  partial_t out_r;

  // x split in a signed upper and an unsigned lower half
  assign x_high_re = i_x.re[X_W-1:X_LOW_W];
  assign x_high_im = i_x.im[X_W-1:X_LOW_W];
  assign x_low_re  = {1'b0, i_x.re[X_LOW_W-1:0]};
  assign x_low_im  = {1'b0, i_x.im[X_LOW_W-1:0]};

  // p - r x, the halves of each product added in the sum
  always_ff @(posedge i_clk) begin
    rr_xr_r[1] <= i_r.re * x_high_re;
    rr_xr_r[0] <= i_r.re * x_low_re;
    ri_xi_r[1] <= i_r.im * x_high_im;
    ri_xi_r[0] <= i_r.im * x_low_im;
    rr_xi_r[1] <= i_r.re * x_high_im;
    rr_xi_r[0] <= i_r.re * x_low_im;
    ri_xr_r[1] <= i_r.im * x_high_re;
    ri_xr_r[0] <= i_r.im * x_low_re;
    p_r <= i_p;
    sum_re_r <= (sum_t'(p_r.re) <<< MANT_FRAC)
        - (sum_t'(rr_xr_r[1]) <<< X_LOW_W) - sum_t'(rr_xr_r[0])
        + (sum_t'(ri_xi_r[1]) <<< X_LOW_W) + sum_t'(ri_xi_r[0]);
    sum_im_r <= (sum_t'(p_r.im) <<< MANT_FRAC)
        - (sum_t'(rr_xi_r[1]) <<< X_LOW_W) - sum_t'(rr_xi_r[0])
        - (sum_t'(ri_xr_r[1]) <<< X_LOW_W) - sum_t'(ri_xr_r[0]);
    out_r.re <= round_saturate(sum_re_r);
    out_r.im <= round_saturate(sum_im_r);
  end

  assign o_p = out_r;

endmodule
