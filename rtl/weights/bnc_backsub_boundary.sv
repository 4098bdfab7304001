module bnc_backsub_boundary
  import bnc_weights_pkg::*;
(
    input  logic                         i_clk,
    input  partial_t                     i_p,
    input  logic     [      RECIP_W-1:0] i_mantissa,
    input  logic     [RECIP_SHIFT_W-1:0] i_shift,
    input  logic                         i_zero,
    output x_t                           o_x
);

  localparam int PRODUCT_W = P_W + RECIP_W + 1;
  localparam int WIDE_W = PRODUCT_W + 4;
  localparam int SHIFT_BIAS = MANT_FRAC;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // x = p m 2^(21 - s), saturated to the solution format. The product is
  // shifted one place less than needed, so rounding is an increment.
  function automatic logic signed [X_W-1:0] scale(product_t product, int shift);
    wide_t value;
    wide_t limit;
    limit = WIDE_W'({1'b0, {(X_W - 1) {1'b1}}});
    if (shift <= 0) begin
      value = wide_t'(product) <<< (1 - shift);
    end else begin
      value = wide_t'(product) >>> (shift - 1);
    end
    value = (value + 1) >>> 1;
    if (value > limit) begin
      return limit[X_W-1:0];
    end else if (value < -limit - 1) begin
      return {1'b1, {(X_W - 1) {1'b0}}};
    end
    return value[X_W-1:0];
  endfunction

  product_t product_re_r;
  product_t product_im_r;
  logic signed [7:0] shift_r;
  x_t x_r;

  always_ff @(posedge i_clk) begin
    product_re_r <= i_p.re * product_t'({1'b0, i_mantissa});
    product_im_r <= i_p.im * product_t'({1'b0, i_mantissa});
    shift_r <= i_zero ? -8'sd3 : 8'(signed'({2'b00, i_shift}) - 8'(SHIFT_BIAS));
    x_r.re <= scale(product_re_r, int'(shift_r));
    x_r.im <= scale(product_im_r, int'(shift_r));
  end

  assign o_x = x_r;

endmodule
