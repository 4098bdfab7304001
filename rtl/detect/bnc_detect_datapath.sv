module bnc_detect_datapath
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_read_valid,
    input  iq_t           [   NUM_ANT-1:0] i_sym_data,
    input  weight_entry_t                  i_weight_data,
    input  soft_value_t   [NUM_LAYERS-1:0] i_prior,
    input  logic                           i_half_valid,
    input  logic                           i_half,
    input  logic          [           2:0] i_half_layers,
    input  det_route_t    [ LLR_LANES-1:0] i_half_routes,
    output logic                           o_valid,
    output logic                           o_half,
    output det_lane_t     [ LLR_LANES-1:0] o_lanes
);

  localparam int PRODUCT_W = WEIGHT_W + SAMPLE_W;
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int PAIR_W = TERM_W + 1;
  localparam int ACC_W = PAIR_W + 1;
  localparam int SQUARE_W = 2 * GAIN_W;
  localparam int GAIN_SUM_W = SQUARE_W + 1;
  localparam int WEIGHTED_W = GAIN_SUM_W + SOFT_VAR_W;
  localparam int NOISE_SUM_W = WEIGHTED_W + 2;
  localparam int NOISE_ALIGN = 2 * GAIN_FRAC + SOFT_VAR_FRAC - NGAIN_FRAC;
  localparam int NOISE_DROP = 2 * GAIN_FRAC + SOFT_VAR_FRAC - NOISE_FRAC;
  localparam int CPRODUCT_W = GAIN_W + SOFT_W;
  localparam int CTERM_W = CPRODUCT_W + 1;
  localparam int CPAIR_W = CTERM_W + 1;
  localparam int CANCEL_W = CPAIR_W + 1;
  localparam int CANCEL_SHIFT = GAIN_FRAC + SOFT_FRAC - SYM_FRAC - 1;
  localparam int TOTAL_W = CANCEL_W + 1;
  localparam int LEFT_MAX = SYM_W;
  localparam int SHIFTED_W = ACC_W + LEFT_MAX + 1;
  localparam int SHIFT_MAX = SHIFTED_W;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int CLAMP_W = SYM_W + 3;
  localparam int OTHERS = NUM_LAYERS - 1;
  localparam int DELAY = SYMBOL_RD_LATENCY + 1;
  localparam int STAGES = 6;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [GAIN_SUM_W-1:0] gain_sum_t;
  typedef logic [WEIGHTED_W-1:0] weighted_t;
  typedef logic [NOISE_SUM_W-1:0] noise_sum_t;
  typedef logic signed [CPRODUCT_W-1:0] cproduct_t;
  typedef logic signed [CTERM_W-1:0] cterm_t;
  typedef logic signed [CPAIR_W-1:0] cpair_t;
  typedef logic signed [CANCEL_W-1:0] cancel_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [SHIFTED_W:0] shifted_t;
  typedef logic signed [CLAMP_W-1:0] clamp_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  typedef struct packed {
    logic signed [SQUARE_W-1:0] im;
    logic signed [SQUARE_W-1:0] re;
  } wide_gain_t;

  localparam clamp_t CLAMP_MAX = clamp_t'((1 <<< (CLAMP_W - 1)) - 1);
  localparam clamp_t CLAMP_MIN = clamp_t'(-(1 <<< (CLAMP_W - 1)));
  localparam clamp_t SYM_MAX = clamp_t'((1 <<< (SYM_W - 1)) - 1);
  localparam clamp_t SYM_MIN = clamp_t'(-(1 <<< (SYM_W - 1)));
  localparam cpair_t ROUND_HALF = cpair_t'(1 <<< CANCEL_SHIFT);

  typedef struct packed {
    logic                       half;
    det_route_t [LLR_LANES-1:0] routes;
  } tag_t;

  // captured ring data, held for both halves
  logic [SYMBOL_RD_LATENCY-1:0] read_r;
  iq_t [NUM_ANT-1:0] sym_r;
  weight_entry_t weight_r;
  soft_value_t [NUM_LAYERS-1:0] prior_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= {read_r[SYMBOL_RD_LATENCY-2:0], i_read_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r[SYMBOL_RD_LATENCY-1]) begin
      sym_r <= i_sym_data;
      weight_r <= i_weight_data;
      prior_r <= i_prior;
    end
  end

  // route stream, aligned with the first multiply
  logic [DELAY-1:0] half_valid_r;
  logic [DELAY-1:0] half_r;
  logic [DELAY-1:0][2:0] half_layers_r;
  det_route_t [DELAY-1:0][LLR_LANES-1:0] half_routes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= '0;
    end else begin
      half_valid_r <= {half_valid_r[DELAY-2:0], i_half_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    half_r <= {half_r[DELAY-2:0], i_half};
    half_layers_r <= {half_layers_r[DELAY-2:0], i_half_layers};
    half_routes_r <= {half_routes_r[DELAY-2:0], i_half_routes};
  end

  logic select_half;
  logic [2:0] layers;
  logic [STAGES-1:0] tag_valid_r;
  tag_t [STAGES-1:0] tag_r;

  assign select_half = half_r[DELAY-1];
  assign layers = half_layers_r[DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[STAGES-2:0], half_valid_r[DELAY-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0].half   <= select_half;
    tag_r[0].routes <= half_routes_r[DELAY-1];
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_r[stage].half   <= tag_r[stage-1].half;
      tag_r[stage].routes <= tag_r[stage-1].routes;
    end
  end

  // two layers per cycle
  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane
    logic [LAYER_W-1:0] layer;
    logic signed [WEIGHT_EXP_W+1:0] shift_signed;
    shift_t shift;

    assign layer = {select_half, 1'(lane)};
    assign shift_signed = (WEIGHT_EXP_W + 2)'(LEFT_MAX - SYM_FRAC) -
        (WEIGHT_EXP_W + 2)'(weight_r.exponent);
    assign shift = (shift_signed < 0) ? '0 :
        (shift_signed > (WEIGHT_EXP_W + 2)'(SHIFT_MAX)) ? shift_t'(SHIFT_MAX) : shift_t'(shift_signed);

    // products
    product_t [NUM_ANT-1:0] re_re_r;
    product_t [NUM_ANT-1:0] im_im_r;
    product_t [NUM_ANT-1:0] re_im_r;
    product_t [NUM_ANT-1:0] im_re_r;
    square_t [OTHERS-1:0] gain_re_r;
    square_t [OTHERS-1:0] gain_im_r;
    logic [OTHERS-1:0] other_used_r;
    logic signed [GAIN_W-1:0] bias_p_r;
    logic [NGAIN_W-1:0] noise_gain_p_r;
    shift_t shift_p_r;

    // gains of the three other layers
    logic [OTHERS-1:0][LAYER_W-1:0] other_layer;
    wide_gain_t [OTHERS-1:0] other_gain;
    gain_t [OTHERS-1:0] other_g;
    soft_value_t [OTHERS-1:0] other_prior;

    always_comb begin
      for (int other = 0; other < OTHERS; other++) begin
        other_layer[other]   = (LAYER_W'(other) >= layer) ? LAYER_W'(other + 1) : LAYER_W'(other);
        other_g[other]       = weight_r.g[layer][other_layer[other]];
        other_gain[other].re = SQUARE_W'(other_g[other].re);
        other_gain[other].im = SQUARE_W'(other_g[other].im);
        other_prior[other]   = prior_r[other_layer[other]];
      end
    end

    always_ff @(posedge i_clk) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        re_re_r[antenna] <= product_t'(weight_r.w[layer][antenna].re) *
            product_t'(sym_r[antenna].re);
        im_im_r[antenna] <= product_t'(weight_r.w[layer][antenna].im) *
            product_t'(sym_r[antenna].im);
        re_im_r[antenna] <= product_t'(weight_r.w[layer][antenna].re) *
            product_t'(sym_r[antenna].im);
        im_re_r[antenna] <= product_t'(weight_r.w[layer][antenna].im) *
            product_t'(sym_r[antenna].re);
      end
      for (int other = 0; other < OTHERS; other++) begin
        gain_re_r[other] <= square_t'(other_gain[other].re * other_gain[other].re);
        gain_im_r[other] <= square_t'(other_gain[other].im * other_gain[other].im);
        other_used_r[other] <= 3'(other_layer[other]) < layers;
      end
      bias_p_r <= weight_r.g[layer][layer].re;
      noise_gain_p_r <= weight_r.noise_gain[layer];
      shift_p_r <= shift;
    end

    // cancellation of the other layers' soft priors, g times s
    cproduct_t [OTHERS-1:0] cancel_rr_r;
    cproduct_t [OTHERS-1:0] cancel_ii_r;
    cproduct_t [OTHERS-1:0] cancel_ri_r;
    cproduct_t [OTHERS-1:0] cancel_ir_r;
    logic [OTHERS-1:0][SOFT_VAR_W-1:0] variance_p_r;

    always_ff @(posedge i_clk) begin
      for (int other = 0; other < OTHERS; other++) begin
        cancel_rr_r[other]  <= cproduct_t'(other_g[other].re) * cproduct_t'(other_prior[other].re);
        cancel_ii_r[other]  <= cproduct_t'(other_g[other].im) * cproduct_t'(other_prior[other].im);
        cancel_ri_r[other]  <= cproduct_t'(other_g[other].re) * cproduct_t'(other_prior[other].im);
        cancel_ir_r[other]  <= cproduct_t'(other_g[other].im) * cproduct_t'(other_prior[other].re);
        variance_p_r[other] <= other_prior[other].variance;
      end
    end

    cterm_t [OTHERS-1:0] cancel_term_re_r;
    cterm_t [OTHERS-1:0] cancel_term_im_r;
    logic [OTHERS-1:0][SOFT_VAR_W-1:0] variance_s_r;

    always_ff @(posedge i_clk) begin
      for (int other = 0; other < OTHERS; other++) begin
        cancel_term_re_r[other] <= other_used_r[other] ?
            cterm_t'(cancel_rr_r[other]) - cterm_t'(cancel_ii_r[other]) : '0;
        cancel_term_im_r[other] <= other_used_r[other] ?
            cterm_t'(cancel_ri_r[other]) + cterm_t'(cancel_ir_r[other]) : '0;
      end
      variance_s_r <= variance_p_r;
    end

    // the half LSB for rounding is folded in here
    cpair_t [1:0] cancel_pair_re_r;
    cpair_t [1:0] cancel_pair_im_r;
    cancel_t cancel_re_r;
    cancel_t cancel_im_r;

    always_ff @(posedge i_clk) begin
      cancel_pair_re_r[0] <= cpair_t'(cancel_term_re_r[0]) + cpair_t'(cancel_term_re_r[1]);
      cancel_pair_im_r[0] <= cpair_t'(cancel_term_im_r[0]) + cpair_t'(cancel_term_im_r[1]);
      cancel_pair_re_r[1] <= cpair_t'(cancel_term_re_r[2]) - ROUND_HALF;
      cancel_pair_im_r[1] <= cpair_t'(cancel_term_im_r[2]) - ROUND_HALF;
      cancel_re_r <= cancel_t'(cancel_pair_re_r[0]) + cancel_t'(cancel_pair_re_r[1]);
      cancel_im_r <= cancel_t'(cancel_pair_im_r[0]) + cancel_t'(cancel_pair_im_r[1]);
    end

    // complex sums and gain powers
    term_t [NUM_ANT-1:0] term_re_r;
    term_t [NUM_ANT-1:0] term_im_r;
    gain_sum_t [OTHERS-1:0] power_r;
    logic signed [GAIN_W-1:0] bias_s_r;
    logic [NGAIN_W-1:0] noise_gain_s_r;
    shift_t shift_s_r;

    always_ff @(posedge i_clk) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        term_re_r[antenna] <= term_t'(re_re_r[antenna]) - term_t'(im_im_r[antenna]);
        term_im_r[antenna] <= term_t'(re_im_r[antenna]) + term_t'(im_re_r[antenna]);
      end
      for (int other = 0; other < OTHERS; other++) begin
        power_r[other] <= other_used_r[other] ?
            gain_sum_t'(gain_re_r[other]) + gain_sum_t'(gain_im_r[other]) : '0;
      end
      bias_s_r <= bias_p_r;
      noise_gain_s_r <= noise_gain_p_r;
      shift_s_r <= shift_p_r;
    end

    // antenna pairs, gain powers weighted by the prior variances
    pair_t [1:0] pair_re_r;
    pair_t [1:0] pair_im_r;
    weighted_t [OTHERS-1:0] weighted_r;
    logic [NGAIN_W-1:0] noise_gain_a_r;
    logic signed [GAIN_W-1:0] bias_a_r;
    shift_t shift_a_r;

    always_ff @(posedge i_clk) begin
      for (int pair = 0; pair < 2; pair++) begin
        pair_re_r[pair] <= pair_t'(term_re_r[2*pair]) + pair_t'(term_re_r[2*pair+1]);
        pair_im_r[pair] <= pair_t'(term_im_r[2*pair]) + pair_t'(term_im_r[2*pair+1]);
      end
      for (int other = 0; other < OTHERS; other++) begin
        weighted_r[other] <= weighted_t'(power_r[other]) * weighted_t'(variance_s_r[other]);
      end
      noise_gain_a_r <= noise_gain_s_r;
      bias_a_r <= bias_s_r;
      shift_a_r <= shift_s_r;
    end

    // full sums
    acc_t acc_re_r;
    acc_t acc_im_r;
    noise_sum_t [1:0] noise_pair_r;
    logic signed [GAIN_W-1:0] bias_b_r;
    shift_t shift_b_r;

    always_ff @(posedge i_clk) begin
      acc_re_r <= acc_t'(pair_re_r[0]) + acc_t'(pair_re_r[1]);
      acc_im_r <= acc_t'(pair_im_r[0]) + acc_t'(pair_im_r[1]);
      noise_pair_r[0] <= noise_sum_t'(weighted_r[0]) + noise_sum_t'(weighted_r[1]);
      noise_pair_r[1] <= noise_sum_t'(weighted_r[2]) +
          (noise_sum_t'(noise_gain_a_r) << NOISE_ALIGN);
      bias_b_r <= bias_a_r;
      shift_b_r <= shift_a_r;
    end

    // exponent shift, leaving one bit for rounding
    function automatic clamp_t shift_clamp(input acc_t value, input shift_t amount);
      shifted_t wide;
      shifted_t moved;
      wide = shifted_t'(value) <<< LEFT_MAX;
      if (amount == '0) begin
        moved = wide <<< 1;
      end else begin
        moved = wide >>> (amount - 1'b1);
      end
      if (moved > shifted_t'(CLAMP_MAX)) begin
        return CLAMP_MAX;
      end else if (moved < shifted_t'(CLAMP_MIN)) begin
        return CLAMP_MIN;
      end
      return clamp_t'(moved);
    endfunction

    // noise rounded up so that a positive sum stays positive
    function automatic logic [NOISE_W-1:0] noise_round(input noise_sum_t value);
      noise_sum_t rounded;
      rounded = (value + noise_sum_t'((1 << NOISE_DROP) - 1)) >> NOISE_DROP;
      if (rounded > noise_sum_t'({NOISE_W{1'b1}})) begin
        return '1;
      end
      return NOISE_W'(rounded);
    endfunction

    clamp_t half_re_r;
    clamp_t half_im_r;
    cancel_t cancel_h_re_r;
    cancel_t cancel_h_im_r;
    noise_sum_t noise_exact_r;
    logic [BIAS_W-1:0] bias_r;

    always_ff @(posedge i_clk) begin
      half_re_r <= shift_clamp(acc_re_r, shift_b_r);
      half_im_r <= shift_clamp(acc_im_r, shift_b_r);
      cancel_h_re_r <= cancel_re_r;
      cancel_h_im_r <= cancel_im_r;
      noise_exact_r <= noise_pair_r[0] + noise_pair_r[1];
      bias_r <= bias_b_r < 0 ? '0 : BIAS_W'(bias_b_r);
    end

    // subtract the cancellation, then round half up and saturate
    function automatic logic signed [SYM_W-1:0] sym_round(input clamp_t value,
                                                          input cancel_t cancel);
      total_t total;
      total_t rounded;
      total   = (total_t'(value) <<< CANCEL_SHIFT) - total_t'(cancel);
      rounded = total >>> (CANCEL_SHIFT + 1);
      if (rounded > total_t'(SYM_MAX)) begin
        return SYM_W'(SYM_MAX);
      end else if (rounded < total_t'(SYM_MIN)) begin
        return SYM_W'(SYM_MIN);
      end
      return SYM_W'(rounded);
    endfunction

    always_ff @(posedge i_clk) begin
      o_lanes[lane].rewritten <= tag_r[STAGES-2].routes[lane].rewritten;
      o_lanes[lane].valid <= tag_r[STAGES-2].routes[lane].valid;
      o_lanes[lane].cw <= tag_r[STAGES-2].routes[lane].cw;
      o_lanes[lane].job <= tag_r[STAGES-2].routes[lane].job;
      o_lanes[lane].extra <= tag_r[STAGES-2].routes[lane].extra;
      o_lanes[lane].bits <= tag_r[STAGES-2].routes[lane].bits;
      o_lanes[lane].column <= tag_r[STAGES-2].routes[lane].column;
      o_lanes[lane].columns <= tag_r[STAGES-2].routes[lane].columns;
      o_lanes[lane].last <= tag_r[STAGES-2].routes[lane].last;
      o_lanes[lane].s_re <= sym_round(half_re_r, cancel_h_re_r);
      o_lanes[lane].s_im <= sym_round(half_im_r, cancel_h_im_r);
      o_lanes[lane].bias <= bias_r;
      o_lanes[lane].noise <= noise_round(noise_exact_r);
    end
  end

  assign o_valid = tag_valid_r[STAGES-1];
  assign o_half  = tag_r[STAGES-1].half;

  // assertions
  if (SYMBOL_RD_LATENCY != WEIGHT_RD_LATENCY || SOFT_RD_LATENCY != SYMBOL_RD_LATENCY ||
      SYMBOL_RD_LATENCY < 2) begin : g_latency_check
    $error("bnc_detect_datapath needs equal ring and soft-store read latencies of at least 2");
  end

  // a zero noise only from an exactly zero sum, which a dead layer's zero gains give
  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_noise_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && o_lanes[lane].valid |->
        (o_lanes[lane].noise == '0) == ($past(g_lane[lane].noise_exact_r) == '0));
  end

endmodule
