module bnc_backsub_post
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start,
    input  x_t            [NUM_LAYERS-1:0][   NUM_ANT-1:0] i_w,
    input  cplx_t         [   NUM_ANT-1:0][NUM_LAYERS-1:0] i_h,
    input  logic          [    MANT_W-1:0]                 i_noise_var,
    input  logic signed   [     EXP_W-1:0]                 i_exponent,
    input  weight_tag_t                                    i_tag,
    output logic                                           o_valid,
    output weight_tag_t                                    o_tag,
    output weight_entry_t                                  o_entry
);

  localparam int LATENCY = 12;
  localparam int X_LOW_W = X_W / 2;
  localparam int X_HIGH_W = X_W - X_LOW_W;
  localparam int G_PRODUCT_W = MANT_W + X_W - X_LOW_W + 1;
  localparam int G_SUM_W = X_W + MANT_W + 3;
  localparam int G_SHIFT = X_FRAC + MANT_FRAC - GAIN_FRAC;
  localparam int SQUARE_W = 2 * X_W;
  localparam int CROSS_W = X_W + 1;
  localparam int SQUARE_SUM_W = SQUARE_W + 3;
  localparam int NGAIN_PRODUCT_W = NORM_W + MANT_W;
  localparam int NGAIN_SHIFT = NORM_FRAC + MANT_FRAC - NGAIN_FRAC;
  localparam int NORM_SHIFT = 2 * X_FRAC - NORM_FRAC;
  localparam int MAG_W = X_W - 1;
  localparam int POSITION_W = $clog2(MAG_W + 1);
  localparam int W_TOP = WEIGHT_W - 2;

  typedef logic signed [G_PRODUCT_W-1:0] g_product_t;
  typedef logic signed [G_SUM_W-1:0] g_sum_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [SQUARE_SUM_W-1:0] square_sum_t;

  function automatic logic signed [GAIN_W-1:0] gain_round(g_sum_t value);
    g_sum_t rounded;
    g_sum_t limit;
    g_sum_t half;
    limit = G_SUM_W'({1'b0, {(GAIN_W - 1) {1'b1}}});
    half = '0;
    half[G_SHIFT-1] = 1'b1;
    rounded = (value + half) >>> G_SHIFT;
    if (rounded > limit) begin
      return limit[GAIN_W-1:0];
    end else if (rounded < -limit - 1) begin
      return {1'b1, {(GAIN_W - 1) {1'b0}}};
    end
    return rounded[GAIN_W-1:0];
  endfunction

  // w 2^-shift rounded half up, saturated to the weight format
  function automatic logic signed [WEIGHT_W-1:0] weight_round(logic signed [X_W-1:0] value,
                                                              int shift);
    logic signed [X_W+WEIGHT_W:0] wide;
    logic signed [X_W+WEIGHT_W:0] half;
    logic signed [X_W+WEIGHT_W:0] limit;
    limit = (X_W + WEIGHT_W + 1)'({1'b0, {(WEIGHT_W - 1) {1'b1}}});
    if (shift <= 0) begin
      wide = (X_W + WEIGHT_W + 1)'(value) <<< (-shift);
    end else begin
      half = '0;
      half[shift-1] = 1'b1;
      wide = ((X_W + WEIGHT_W + 1)'(value) + half) >>> shift;
    end
    if (wide > limit) begin
      return limit[WEIGHT_W-1:0];
    end else if (wide < -limit) begin
      return -limit[WEIGHT_W-1:0];
    end
    return wide[WEIGHT_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(logic signed [X_W-1:0] value);
    logic [X_W-1:0] absolute;
    absolute = value < 0 ? X_W'(-value) : X_W'(value);
    return absolute[X_W-1] ? {MAG_W{1'b1}} : absolute[MAG_W-1:0];
  endfunction

  // start pipeline and inputs
  logic [LATENCY-1:0] pipe_r;
  x_t [NUM_LAYERS-1:0][NUM_ANT-1:0] w_r;
  cplx_t [NUM_ANT-1:0][NUM_LAYERS-1:0] h_r;
  logic [MANT_W-1:0] noise_var_r;
  logic signed [EXP_W-1:0] exponent_r;
  weight_tag_t tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_r <= '0;
    end else begin
      pipe_r <= {pipe_r[LATENCY-2:0], i_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      w_r <= i_w;
      h_r <= i_h;
      noise_var_r <= i_noise_var;
      exponent_r <= i_exponent;
      tag_r <= i_tag;
    end
  end

  // g = w h, two entries per tick, operands registered ahead of the multipliers
  logic [2:0] g_step;
  logic [2:0] g_step_r[3];
  x_t g_w_r[2][NUM_ANT];
  cplx_t g_h_r[2][2][NUM_ANT];
  g_product_t g_product_re_r[2][NUM_ANT][2][2];
  g_product_t g_product_im_r[2][NUM_ANT][2][2];
  g_sum_t g_sum_re_r[2];
  g_sum_t g_sum_im_r[2];
  gain_t [NUM_LAYERS-1:0][NUM_LAYERS-1:0] g_r;

  always_comb begin
    g_step = '0;
    for (int k = 0; k < 8; k++) begin
      if (pipe_r[k]) begin
        g_step = 3'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      int layer;
      layer = int'(g_step) / 2;
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        logic signed [X_W-X_LOW_W-1:0] w_high_re;
        logic signed [X_W-X_LOW_W-1:0] w_high_im;
        logic signed [X_LOW_W:0] w_low_re;
        logic signed [X_LOW_W:0] w_low_im;
        g_w_r[j][ant] <= w_r[layer][ant];

        // upper and lower halves of w, added in the sum
        w_high_re = g_w_r[j][ant].re[X_W-1:X_LOW_W];
        w_high_im = g_w_r[j][ant].im[X_W-1:X_LOW_W];
        w_low_re  = {1'b0, g_w_r[j][ant].re[X_LOW_W-1:0]};
        w_low_im  = {1'b0, g_w_r[j][ant].im[X_LOW_W-1:0]};
        g_product_re_r[j][ant][0][1] <= w_high_re * g_h_r[0][j][ant].re;
        g_product_re_r[j][ant][0][0] <= w_low_re * g_h_r[1][j][ant].re;
        g_product_re_r[j][ant][1][1] <= w_high_im * g_h_r[0][j][ant].im;
        g_product_re_r[j][ant][1][0] <= w_low_im * g_h_r[1][j][ant].im;
        g_product_im_r[j][ant][0][1] <= w_high_re * g_h_r[0][j][ant].im;
        g_product_im_r[j][ant][0][0] <= w_low_re * g_h_r[1][j][ant].im;
        g_product_im_r[j][ant][1][1] <= w_high_im * g_h_r[0][j][ant].re;
        g_product_im_r[j][ant][1][0] <= w_low_im * g_h_r[1][j][ant].re;
      end
    end
    g_step_r[0] <= g_step;
    g_step_r[1] <= g_step_r[0];
    g_step_r[2] <= g_step_r[1];
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      g_sum_t sum_re;
      g_sum_t sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        sum_re += (g_sum_t'(g_product_re_r[j][ant][0][1]) <<< X_LOW_W)
            + g_sum_t'(g_product_re_r[j][ant][0][0])
            - (g_sum_t'(g_product_re_r[j][ant][1][1]) <<< X_LOW_W)
            - g_sum_t'(g_product_re_r[j][ant][1][0]);
        sum_im += (g_sum_t'(g_product_im_r[j][ant][0][1]) <<< X_LOW_W)
            + g_sum_t'(g_product_im_r[j][ant][0][0])
            + (g_sum_t'(g_product_im_r[j][ant][1][1]) <<< X_LOW_W)
            + g_sum_t'(g_product_im_r[j][ant][1][0]);
      end
      g_sum_re_r[j] <= sum_re;
      g_sum_im_r[j] <= sum_im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_r[10:3] != '0) begin
      for (int j = 0; j < 2; j++) begin
        g_r[int'(g_step_r[2])/2][2*(int'(g_step_r[2])%2)+j].re <= gain_round(g_sum_re_r[j]);
        g_r[int'(g_step_r[2])/2][2*(int'(g_step_r[2])%2)+j].im <= gain_round(g_sum_im_r[j]);
      end
    end
  end

  // noise gains sigma^2 ||w_n||^2, one layer per tick, the row registered first
  logic [1:0] noise_layer;
  logic [1:0] noise_layer_r[5];
  x_t noise_row_r[NUM_ANT];
  square_t outer_r[NUM_ANT][2];
  cross_t cross_r[NUM_ANT][2];
  square_t square_r[NUM_ANT][2];
  logic [NORM_W-1:0] norm_r;
  logic [NGAIN_PRODUCT_W-1:0] ngain_product_r;
  logic [NUM_LAYERS-1:0][NGAIN_W-1:0] ngain_r;

  assign noise_layer = pipe_r[1] ? 2'd1 : pipe_r[2] ? 2'd2 : pipe_r[3] ? 2'd3 : 2'd0;

  // x^2 from its halves, h^2 and l^2 side by side and 2hl added one tick later
  always_ff @(posedge i_clk) begin
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      logic signed [SQUARE_W-1:0] square_re;
      logic signed [SQUARE_W-1:0] square_im;
      logic signed [X_HIGH_W-1:0] high_re;
      logic signed [X_HIGH_W-1:0] high_im;
      logic signed [X_LOW_W:0] low_re;
      logic signed [X_LOW_W:0] low_im;
      noise_row_r[ant] <= w_r[noise_layer][ant];
      high_re = noise_row_r[ant].re[X_W-1:X_LOW_W];
      high_im = noise_row_r[ant].im[X_W-1:X_LOW_W];
      low_re  = {1'b0, noise_row_r[ant].re[X_LOW_W-1:0]};
      low_im  = {1'b0, noise_row_r[ant].im[X_LOW_W-1:0]};
      outer_r[ant][0] <= {(2 * X_HIGH_W)'(high_re * high_re), (2 * X_LOW_W)'(low_re * low_re)};
      outer_r[ant][1] <= {(2 * X_HIGH_W)'(high_im * high_im), (2 * X_LOW_W)'(low_im * low_im)};
      cross_r[ant][0] <= high_re * low_re;
      cross_r[ant][1] <= high_im * low_im;

      square_re = outer_r[ant][0] + (SQUARE_W'(cross_r[ant][0]) <<< (X_LOW_W + 1));
      square_im = outer_r[ant][1] + (SQUARE_W'(cross_r[ant][1]) <<< (X_LOW_W + 1));
      square_r[ant][0] <= square_re;
      square_r[ant][1] <= square_im;
    end
    noise_layer_r[0] <= noise_layer;
    for (int stage = 1; stage < 5; stage++) begin
      noise_layer_r[stage] <= noise_layer_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    square_sum_t sum;
    square_sum_t rounded;
    sum = '0;
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      sum += square_sum_t'(square_r[ant][0]) + square_sum_t'(square_r[ant][1]);
    end
    rounded = (sum + (square_sum_t'(1) << (NORM_SHIFT - 1))) >> NORM_SHIFT;
    norm_r <= rounded > square_sum_t'({NORM_W{1'b1}}) ? {NORM_W{1'b1}} : rounded[NORM_W-1:0];
    ngain_product_r <= NGAIN_PRODUCT_W'(norm_r) * NGAIN_PRODUCT_W'(noise_var_r);
  end

  always_ff @(posedge i_clk) begin
    if (pipe_r[8:5] != '0) begin
      logic [NGAIN_PRODUCT_W-1:0] rounded;
      rounded = (ngain_product_r + (NGAIN_PRODUCT_W'(1) << (NGAIN_SHIFT - 1))) >> NGAIN_SHIFT;
      ngain_r[noise_layer_r[4]] <= rounded > NGAIN_PRODUCT_W'({NGAIN_W{1'b1}}) ? {NGAIN_W{1'b1}}
          : rounded[NGAIN_W-1:0];
    end
  end

  // block exponent of w
  logic [MAG_W-1:0] magnitude_or;
  logic [MAG_W-1:0] magnitude_or_r;
  logic [POSITION_W-1:0] leading_zeros;
  logic magnitude_zero;
  logic signed [7:0] shift_r;
  weight_t [NUM_LAYERS-1:0][NUM_ANT-1:0] w_out_r;
  logic signed [WEIGHT_EXP_W-1:0] exponent_out_r;
  weight_tag_t tag_out_r;

  always_comb begin
    magnitude_or = '0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        magnitude_or |= magnitude(w_r[layer][ant].re) | magnitude(w_r[layer][ant].im);
      end
    end
  end

  bnc_lzc #(
      .WIDTH(MAG_W)
  ) u_lzc (
      .i_value   (magnitude_or_r),
      .o_count   (leading_zeros),
      .o_all_zero(magnitude_zero)
  );

  always_ff @(posedge i_clk) begin
    if (pipe_r[0]) begin
      magnitude_or_r <= magnitude_or;
    end
    if (pipe_r[1]) begin
      if (magnitude_zero) begin
        shift_r <= -8'(W_TOP);
      end else begin
        shift_r <= 8'(MAG_W - 1 - int'(leading_zeros) - W_TOP);
      end
    end
    if (pipe_r[3]) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          w_out_r[layer][ant].re <= weight_round(w_r[layer][ant].re, int'(shift_r));
          w_out_r[layer][ant].im <= weight_round(w_r[layer][ant].im, int'(shift_r));
        end
      end
      exponent_out_r <= WEIGHT_EXP_W'(int'(shift_r) - X_FRAC - int'(exponent_r));
      tag_out_r <= tag_r;
    end
  end

  assign o_valid = pipe_r[LATENCY-1];
  assign o_tag = tag_out_r;
  assign o_entry.exponent = exponent_out_r;
  assign o_entry.noise_gain = ngain_r;
  assign o_entry.g = g_r;
  assign o_entry.w = w_out_r;

  // Two copies of h, one for the products of each half of w, so that each operand
  // register drives half the multipliers. Both are kept, or synthesis merges them.
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        g_h_r[0][j][antenna] <= h_r[antenna][2 * (int'(g_step) % 2) + j];
        g_h_r[1][j][antenna] <= h_r[antenna][2 * (int'(g_step) % 2) + j];
      end
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start || (pipe_r[6:0] == '0));

endmodule
