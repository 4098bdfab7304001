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
  localparam int HIGH_W = SUM_W - MANT_FRAC;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [HIGH_W-1:0] sum;
    logic [HIGH_W-1:0] carry;
    logic              low_carry;
  } split_sum_t;

  // rounding half and the ones of the negated terms, placed in the clear low bits of p
  function automatic sum_t constants(int negated);
    sum_t half;
    half = sum_t'(negated);
    half[MANT_FRAC-1] = 1'b1;
    return half;
  endfunction

  // Five terms are reduced to a sum and a carry vector, and only the carry out of
  // the fraction bits is resolved here, so the sum cycle holds no wide adder.
  function automatic split_sum_t compress(sum_t terms[5]);
    sum_t sum;
    sum_t carry;
    sum_t next_sum;
    logic [MANT_FRAC:0] low;
    split_sum_t result;

    sum   = terms[0] ^ terms[1] ^ terms[2];
    carry = ((terms[0] & terms[1]) | (terms[0] & terms[2]) | (terms[1] & terms[2])) << 1;
    for (int term = 3; term < 5; term++) begin
      next_sum = sum ^ carry ^ terms[term];
      carry = ((sum & carry) | (sum & terms[term]) | (carry & terms[term])) << 1;
      sum = next_sum;
    end

    low = {1'b0, sum[MANT_FRAC-1:0]} + {1'b0, carry[MANT_FRAC-1:0]};
    result.sum = sum[SUM_W-1:MANT_FRAC];
    result.carry = carry[SUM_W-1:MANT_FRAC];
    result.low_carry = low[MANT_FRAC];
    return result;
  endfunction

  // join the upper bits, already rounded, and saturate
  function automatic logic signed [P_W-1:0] round_saturate(split_sum_t value);
    logic signed [HIGH_W-1:0] rounded;
    logic signed [HIGH_W-1:0] limit;
    limit   = HIGH_W'({1'b0, {(P_W - 1) {1'b1}}});
    rounded = value.sum + value.carry + HIGH_W'(value.low_carry);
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
  sum_t terms_re[5];
  sum_t terms_im[5];
  split_sum_t sum_re_r;
  split_sum_t sum_im_r;
  partial_t out_r;

  // x split in a signed upper and an unsigned lower half
  assign x_high_re = i_x.re[X_W-1:X_LOW_W];
  assign x_high_im = i_x.im[X_W-1:X_LOW_W];
  assign x_low_re  = {1'b0, i_x.re[X_LOW_W-1:0]};
  assign x_low_im  = {1'b0, i_x.im[X_LOW_W-1:0]};

  // terms of p - r x, each subtrahend as its ones' complement
  always_comb begin
    terms_re[0] = (sum_t'(p_r.re) <<< MANT_FRAC) | constants(2);
    terms_re[1] = ~(sum_t'(rr_xr_r[1]) <<< X_LOW_W);
    terms_re[2] = ~sum_t'(rr_xr_r[0]);
    terms_re[3] = sum_t'(ri_xi_r[1]) <<< X_LOW_W;
    terms_re[4] = sum_t'(ri_xi_r[0]);
    terms_im[0] = (sum_t'(p_r.im) <<< MANT_FRAC) | constants(4);
    terms_im[1] = ~(sum_t'(rr_xi_r[1]) <<< X_LOW_W);
    terms_im[2] = ~sum_t'(rr_xi_r[0]);
    terms_im[3] = ~(sum_t'(ri_xr_r[1]) <<< X_LOW_W);
    terms_im[4] = ~sum_t'(ri_xr_r[0]);
  end

  // products of the halves of x, then the sum and the rounding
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
    sum_re_r <= compress(terms_re);
    sum_im_r <= compress(terms_im);
    out_r.re <= round_saturate(sum_re_r);
    out_r.im <= round_saturate(sum_im_r);
  end

  assign o_p = out_r;

endmodule
