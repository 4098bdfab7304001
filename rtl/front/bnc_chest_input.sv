module bnc_chest_input
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_pilot_valid,
    input  logic       [ANT_W-1:0] i_pilot_antenna,
    input  sc_t                    i_pilot_sc,
    input  iq_t                    i_pilot_data,
    input  frame_cfg_t             i_pilot_cfg,
    output logic                   o_tag_valid,
    output pilot_tag_t             o_tag,
    output logic                   o_fft_valid,
    output logic                   o_fft_first,
    output tap_t                   o_fft_re,
    output tap_t                   o_fft_im
);

  localparam int LOOKAHEAD = 4;
  localparam int EXTEND_MIN_SC = 16;
  localparam int SLOPE_FRAC = 20;
  localparam int SLOPE_W = SLOPE_FRAC + 1;
  localparam int STEPS_W = 10;
  localparam int DIVIDE_COUNT_W = 5;
  localparam int DIFF_W = TAP_W + 1;
  localparam int SCALED_W = DIFF_W + STEPS_W + 1;
  localparam int BASIS_W = SLOPE_W + 2;
  localparam int SUM_W = SCALED_W + BASIS_W + 2;
  localparam int FILL_STAGES = 8;
  localparam logic signed [SUM_W-1:0] FILL_MAX = SUM_W'((1 << (TAP_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] FILL_MIN = -SUM_W'(1 << (TAP_W - 1));
  localparam logic [SLOPE_FRAC-1:0] ROUND_HALF = 1 << (SLOPE_FRAC - 1);

  function automatic tap_t saturate_tap(input logic signed [SUM_W-1:0] value);
    if (value > FILL_MAX) return TAP_W'(FILL_MAX);
    if (value < FILL_MIN) return TAP_W'(FILL_MIN);
    return TAP_W'(value);
  endfunction

  pilot_tag_t tag_r;
  logic setup;
  logic delayed_valid;
  logic delayed_first;
  iq_t delayed_data;
  logic zc_ready;
  logic [ANGLE_W-1:0] alpha;
  logic aligned_valid_r;
  logic aligned_first_r;
  iq_t aligned_data_r;
  logic despread_valid;
  logic despread_first;
  tap_t despread_re;
  tap_t despread_im;

  // divider for the guard slopes
  logic divide_busy_r;
  logic [DIVIDE_COUNT_W-1:0] divide_count_r;
  logic [STEPS_W-1:0] divisor_short_r;
  logic [STEPS_W:0] remainder_short_r;
  logic [STEPS_W:0] remainder_long_r;
  logic [STEPS_W+1:0] shifted_short;
  logic [STEPS_W+1:0] shifted_long;
  logic [SLOPE_W-1:0] recip_short_r;
  logic [SLOPE_W-1:0] recip_long_r;

  // stream configuration, held for the whole block
  logic [LOOKAHEAD-1:0] head_valid_r;
  logic [LOOKAHEAD-1:0] head_first_r;
  tap_iq_t history_r[LOOKAHEAD+1];
  logic [11:0] points_r;
  logic [10:0] half_sc_r;
  logic [10:0] last_used_r;
  logic extend_r;
  logic [1:0] short_classes_r;
  logic [SLOPE_W-1:0] stream_short_r;
  logic [SLOPE_W-1:0] stream_long_r;
  logic [STEPS_W-1:0] stream_steps_r;

  // position stream
  logic active_r;
  logic [10:0] position_r;
  logic [10:0] position;
  logic pre_start;
  logic starting;
  logic streaming;
  logic [1:0] class_index;
  logic in_lower;
  logic at_dc;
  logic in_upper;
  logic in_guard;

  // band-edge and dc fill
  tap_iq_t high_r[4];
  tap_iq_t after_r[4];
  tap_iq_t before_r[4];
  tap_iq_t low_r[4];
  tap_iq_t dc_below_r;
  logic [SLOPE_W-1:0] fraction_r[4];
  logic short_class;
  logic [SLOPE_W-1:0] recip;
  logic [SLOPE_W-1:0] fraction;
  logic signed [DIFF_W-1:0] dc_sum_re;
  logic signed [DIFF_W-1:0] dc_sum_im;

  // fill pipeline, one stage per register
  logic [FILL_STAGES-1:0] valid_pipe_r;
  logic [FILL_STAGES-1:0] first_pipe_r;
  logic [FILL_STAGES-1:0] guard_pipe_r;
  tap_iq_t value_pipe_r[FILL_STAGES];
  tap_iq_t start_pipe_r[FILL_STAGES];

  logic [SLOPE_W-1:0] a_t_r;
  logic [STEPS_W-1:0] a_steps_r;
  logic signed [DIFF_W-1:0] a_span_re_r;
  logic signed [DIFF_W-1:0] a_span_im_r;
  logic signed [DIFF_W-1:0] a_slope0_re_r;
  logic signed [DIFF_W-1:0] a_slope0_im_r;
  logic signed [DIFF_W-1:0] a_slope1_re_r;
  logic signed [DIFF_W-1:0] a_slope1_im_r;

  logic [SLOPE_W-1:0] b_t_r;
  logic [2*SLOPE_W-1:0] b_square_r;
  logic signed [DIFF_W-1:0] b_span_re_r;
  logic signed [DIFF_W-1:0] b_span_im_r;
  logic signed [SCALED_W-1:0] b_m0_re_r;
  logic signed [SCALED_W-1:0] b_m0_im_r;
  logic signed [SCALED_W-1:0] b_m1_re_r;
  logic signed [SCALED_W-1:0] b_m1_im_r;

  logic [SLOPE_W-1:0] c_t_r;
  logic [SLOPE_W-1:0] c_t2_r;
  logic signed [DIFF_W-1:0] c_span_re_r;
  logic signed [DIFF_W-1:0] c_span_im_r;
  logic signed [SCALED_W-1:0] c_m0_re_r;
  logic signed [SCALED_W-1:0] c_m0_im_r;
  logic signed [SCALED_W-1:0] c_m1_re_r;
  logic signed [SCALED_W-1:0] c_m1_im_r;

  logic [SLOPE_W-1:0] d_t_r;
  logic [SLOPE_W-1:0] d_t2_r;
  logic [2*SLOPE_W-1:0] d_cube_r;
  logic signed [DIFF_W-1:0] d_span_re_r;
  logic signed [DIFF_W-1:0] d_span_im_r;
  logic signed [SCALED_W-1:0] d_m0_re_r;
  logic signed [SCALED_W-1:0] d_m0_im_r;
  logic signed [SCALED_W-1:0] d_m1_re_r;
  logic signed [SCALED_W-1:0] d_m1_im_r;

  logic signed [BASIS_W-1:0] e_t_r;
  logic signed [BASIS_W-1:0] e_t2_r;
  logic signed [BASIS_W-1:0] e_t3_r;
  logic signed [DIFF_W-1:0] e_span_re_r;
  logic signed [DIFF_W-1:0] e_span_im_r;
  logic signed [SCALED_W-1:0] e_m0_re_r;
  logic signed [SCALED_W-1:0] e_m0_im_r;
  logic signed [SCALED_W-1:0] e_m1_re_r;
  logic signed [SCALED_W-1:0] e_m1_im_r;

  logic signed [BASIS_W-1:0] f_h01_r;
  logic signed [BASIS_W-1:0] f_h10_r;
  logic signed [BASIS_W-1:0] f_h11_r;
  logic signed [DIFF_W-1:0] f_span_re_r;
  logic signed [DIFF_W-1:0] f_span_im_r;
  logic signed [SCALED_W-1:0] f_m0_re_r;
  logic signed [SCALED_W-1:0] f_m0_im_r;
  logic signed [SCALED_W-1:0] f_m1_re_r;
  logic signed [SCALED_W-1:0] f_m1_im_r;

  logic signed [SUM_W-1:0] g_span_re_r;
  logic signed [SUM_W-1:0] g_span_im_r;
  logic signed [SUM_W-1:0] g_m0_re_r;
  logic signed [SUM_W-1:0] g_m0_im_r;
  logic signed [SUM_W-1:0] g_m1_re_r;
  logic signed [SUM_W-1:0] g_m1_im_r;

  logic signed [SUM_W-1:0] h_total_re_r;
  logic signed [SUM_W-1:0] h_total_im_r;

  logic signed [SUM_W-1:0] fill_re;
  logic signed [SUM_W-1:0] fill_im;

  logic fft_valid_r;
  logic fft_first_r;
  tap_t fft_re_r;
  tap_t fft_im_r;

  // pilot of one antenna: configuration at k = 0, samples delayed while 4096 u / Nzc is formed
  assign setup = i_pilot_valid && i_pilot_sc == '0;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      tag_r.cfg <= i_pilot_cfg;
      tag_r.antenna <= i_pilot_antenna;
    end
  end

  bnc_fft_delay #(
      .DEPTH(PILOT_DELAY),
      .WIDTH(32),
      .TAG_W(2)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({i_pilot_valid, setup}),
      .i_data (i_pilot_data),
      .o_tag  ({delayed_valid, delayed_first}),
      .o_data (delayed_data)
  );

  bnc_chest_zc u_zc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_setup (setup),
      .i_length(i_pilot_cfg.zc_length),
      .i_root  (i_pilot_cfg.zc_root),
      .o_ready (zc_ready),
      .i_valid (delayed_valid),
      .i_first (delayed_first),
      .o_alpha (alpha)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aligned_valid_r <= 1'b0;
      aligned_first_r <= 1'b0;
    end else begin
      aligned_valid_r <= delayed_valid;
      aligned_first_r <= delayed_first;
    end
  end

  always_ff @(posedge i_clk) begin
    aligned_data_r <= delayed_data;
  end

  // despread, Y conj(z) is Y times the twiddle of angle -alpha
  bnc_fft_twiddle #(
      .WIDTH(SAMPLE_W),
      .OUT_W(TAP_W),
      .SHIFT(TWIDDLE_FRAC - DESPREAD_FRAC),
      .TAG_W(2)
  ) u_despread (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({aligned_valid_r, aligned_first_r}),
      .i_re   (aligned_data_r.re),
      .i_im   (aligned_data_r.im),
      .i_alpha(-alpha),
      .o_tag  ({despread_valid, despread_first}),
      .o_re   (despread_re),
      .o_im   (despread_im)
  );

  // guard slopes 2^20 / S for both class lengths, S = N/4 - floor(K/4) and S + 1
  assign shifted_short = {remainder_short_r, divide_count_r == '0};
  assign shifted_long  = {remainder_long_r, divide_count_r == '0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divide_busy_r  <= 1'b0;
      divide_count_r <= '0;
    end else if (setup) begin
      divide_busy_r  <= 1'b1;
      divide_count_r <= '0;
    end else if (divide_busy_r) begin
      divide_count_r <= divide_count_r + 1'b1;
      divide_busy_r  <= divide_count_r != DIVIDE_COUNT_W'(SLOPE_FRAC);
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      divisor_short_r <= STEPS_W'(fft_points(
          i_pilot_cfg.fft_size
      ) >> 2) - STEPS_W'(i_pilot_cfg.num_sc >> 2);
      remainder_short_r <= '0;
      remainder_long_r <= '0;
      recip_short_r <= '0;
      recip_long_r <= '0;
    end else if (divide_busy_r) begin
      if (shifted_short >= (STEPS_W + 2)'(divisor_short_r)) begin
        remainder_short_r <= (STEPS_W + 1)'(shifted_short - (STEPS_W + 2)'(divisor_short_r));
        recip_short_r <= {recip_short_r[SLOPE_W-2:0], 1'b1};
      end else begin
        remainder_short_r <= (STEPS_W + 1)'(shifted_short);
        recip_short_r <= {recip_short_r[SLOPE_W-2:0], 1'b0};
      end
      if (shifted_long >= (STEPS_W + 2)'(divisor_short_r) + 1'b1) begin
        remainder_long_r <= (STEPS_W + 1)'(shifted_long - (STEPS_W + 2)'(divisor_short_r) - 1'b1);
        recip_long_r <= {recip_long_r[SLOPE_W-2:0], 1'b1};
      end else begin
        remainder_long_r <= (STEPS_W + 1)'(shifted_long);
        recip_long_r <= {recip_long_r[SLOPE_W-2:0], 1'b0};
      end
    end
  end

  // despread values held LOOKAHEAD cycles so the dc fill can see D(K/2 + 3)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      head_first_r <= '0;
    end else begin
      head_valid_r <= {head_valid_r[LOOKAHEAD-2:0], despread_valid};
      head_first_r <= {head_first_r[LOOKAHEAD-2:0], despread_first};
    end
  end

  always_ff @(posedge i_clk) begin
    history_r[0].re <= despread_re;
    history_r[0].im <= despread_im;
    for (int i = 1; i <= LOOKAHEAD; i++) begin
      history_r[i] <= history_r[i-1];
    end
  end

  // The next antenna's setup overwrites tag_r and the slopes while this
  // block still streams its guard, so the block keeps its own copies.
  assign pre_start = head_valid_r[LOOKAHEAD-2] && head_first_r[LOOKAHEAD-2];
  assign starting  = head_valid_r[LOOKAHEAD-1] && head_first_r[LOOKAHEAD-1];

  always_ff @(posedge i_clk) begin
    if (pre_start) begin
      points_r <= fft_points(tag_r.cfg.fft_size);
      half_sc_r <= 11'(tag_r.cfg.num_sc >> 1);
      last_used_r <= 11'(tag_r.cfg.num_sc);
      extend_r <= tag_r.cfg.num_sc >= SC_W'(EXTEND_MIN_SC);
      short_classes_r <= tag_r.cfg.num_sc[1:0];
      stream_short_r <= recip_short_r;
      stream_long_r <= recip_long_r;
      stream_steps_r <= divisor_short_r;
    end
  end

  // inverse transform input in position order m: lower half, dc, upper half, guard
  assign position = starting ? '0 : position_r + 1'b1;
  assign streaming = starting || active_r;
  assign class_index = position[1:0];
  assign in_lower = position < half_sc_r;
  assign at_dc = position == half_sc_r;
  assign in_upper = position > half_sc_r && position <= last_used_r;
  assign in_guard = position > last_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      position_r <= '0;
    end else if (streaming) begin
      position_r <= position;
      active_r   <= 12'(position) != points_r - 1'b1;
    end
  end

  // edge values of each residue class
  always_ff @(posedge i_clk) begin
    if (streaming) begin
      if (position < 11'(4)) begin
        high_r[class_index] <= history_r[LOOKAHEAD-1];
      end
      if (position >= 11'(4) && position < 11'(8)) begin
        after_r[class_index] <= history_r[LOOKAHEAD-1];
      end
      if (position + 11'(4) == half_sc_r) begin
        dc_below_r <= history_r[LOOKAHEAD-1];
      end
      if (in_upper && position + 11'(8) > last_used_r && position + 11'(4) <= last_used_r) begin
        before_r[class_index] <= history_r[LOOKAHEAD];
      end
      if (in_upper && position + 11'(4) > last_used_r) begin
        low_r[class_index] <= history_r[LOOKAHEAD];
      end
    end
  end

  // fraction t = j / S of guard step j, accumulated per class
  assign short_class = class_index <= short_classes_r;
  assign recip = short_class ? stream_short_r : stream_long_r;
  assign fraction = fraction_r[class_index] + recip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < 4; c++) begin
        fraction_r[c] <= '0;
      end
    end else if (streaming) begin
      fraction_r[class_index] <= in_guard ? fraction : '0;
    end
  end

  assign dc_sum_re = DIFF_W'(dc_below_r.re) + DIFF_W'(history_r[0].re) + 1'b1;
  assign dc_sum_im = DIFF_W'(dc_below_r.im) + DIFF_W'(history_r[0].im) + 1'b1;

  // control and pass-through values along the fill pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
      first_pipe_r <= '0;
      fft_valid_r  <= 1'b0;
      fft_first_r  <= 1'b0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[FILL_STAGES-2:0], streaming};
      first_pipe_r <= {first_pipe_r[FILL_STAGES-2:0], starting};
      fft_valid_r  <= valid_pipe_r[FILL_STAGES-1];
      fft_first_r  <= first_pipe_r[FILL_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    guard_pipe_r <= {guard_pipe_r[FILL_STAGES-2:0], in_guard && extend_r};
    start_pipe_r[0] <= low_r[class_index];
    if (in_lower) begin
      value_pipe_r[0] <= history_r[LOOKAHEAD-1];
    end else if (at_dc && extend_r) begin
      value_pipe_r[0].re <= TAP_W'(dc_sum_re >>> 1);
      value_pipe_r[0].im <= TAP_W'(dc_sum_im >>> 1);
    end else if (in_upper) begin
      value_pipe_r[0] <= history_r[LOOKAHEAD];
    end else begin
      value_pipe_r[0] <= '0;
    end
    for (int i = 1; i < FILL_STAGES; i++) begin
      value_pipe_r[i] <= value_pipe_r[i-1];
      start_pipe_r[i] <= start_pipe_r[i-1];
    end
  end

  // a: class values, span p1 - p0 and the step slopes at both ends
  always_ff @(posedge i_clk) begin
    a_t_r <= fraction;
    a_steps_r <= short_class ? stream_steps_r : stream_steps_r + 1'b1;
    a_span_re_r <= DIFF_W'(high_r[class_index].re) - DIFF_W'(low_r[class_index].re);
    a_span_im_r <= DIFF_W'(high_r[class_index].im) - DIFF_W'(low_r[class_index].im);
    a_slope0_re_r <= DIFF_W'(low_r[class_index].re) - DIFF_W'(before_r[class_index].re);
    a_slope0_im_r <= DIFF_W'(low_r[class_index].im) - DIFF_W'(before_r[class_index].im);
    a_slope1_re_r <= DIFF_W'(after_r[class_index].re) - DIFF_W'(high_r[class_index].re);
    a_slope1_im_r <= DIFF_W'(after_r[class_index].im) - DIFF_W'(high_r[class_index].im);
  end

  // b: t^2 and the end slopes in units of the whole guard, m = slope S
  always_ff @(posedge i_clk) begin
    b_t_r <= a_t_r;
    b_square_r <= (2 * SLOPE_W)'(a_t_r) * (2 * SLOPE_W)'(a_t_r);
    b_span_re_r <= a_span_re_r;
    b_span_im_r <= a_span_im_r;
    b_m0_re_r <= SCALED_W'(a_slope0_re_r) * $signed(SCALED_W'(a_steps_r));
    b_m0_im_r <= SCALED_W'(a_slope0_im_r) * $signed(SCALED_W'(a_steps_r));
    b_m1_re_r <= SCALED_W'(a_slope1_re_r) * $signed(SCALED_W'(a_steps_r));
    b_m1_im_r <= SCALED_W'(a_slope1_im_r) * $signed(SCALED_W'(a_steps_r));
  end

  // c: t2 rounded
  always_ff @(posedge i_clk) begin
    c_t_r <= b_t_r;
    c_t2_r <= SLOPE_W'((b_square_r + (2 * SLOPE_W)'(ROUND_HALF)) >> SLOPE_FRAC);
    c_span_re_r <= b_span_re_r;
    c_span_im_r <= b_span_im_r;
    c_m0_re_r <= b_m0_re_r;
    c_m0_im_r <= b_m0_im_r;
    c_m1_re_r <= b_m1_re_r;
    c_m1_im_r <= b_m1_im_r;
  end

  // d: t2 t
  always_ff @(posedge i_clk) begin
    d_t_r <= c_t_r;
    d_t2_r <= c_t2_r;
    d_cube_r <= (2 * SLOPE_W)'(c_t2_r) * (2 * SLOPE_W)'(c_t_r);
    d_span_re_r <= c_span_re_r;
    d_span_im_r <= c_span_im_r;
    d_m0_re_r <= c_m0_re_r;
    d_m0_im_r <= c_m0_im_r;
    d_m1_re_r <= c_m1_re_r;
    d_m1_im_r <= c_m1_im_r;
  end

  // e: t3 rounded
  always_ff @(posedge i_clk) begin
    e_t_r <= $signed(BASIS_W'(d_t_r));
    e_t2_r <= $signed(BASIS_W'(d_t2_r));
    e_t3_r <= $signed(BASIS_W'((d_cube_r + (2 * SLOPE_W)'(ROUND_HALF)) >> SLOPE_FRAC));
    e_span_re_r <= d_span_re_r;
    e_span_im_r <= d_span_im_r;
    e_m0_re_r <= d_m0_re_r;
    e_m0_im_r <= d_m0_im_r;
    e_m1_re_r <= d_m1_re_r;
    e_m1_im_r <= d_m1_im_r;
  end

  // f: Hermite basis
  always_ff @(posedge i_clk) begin
    f_h01_r <= 3 * e_t2_r - 2 * e_t3_r;
    f_h10_r <= e_t_r - 2 * e_t2_r + e_t3_r;
    f_h11_r <= e_t3_r - e_t2_r;
    f_span_re_r <= e_span_re_r;
    f_span_im_r <= e_span_im_r;
    f_m0_re_r <= e_m0_re_r;
    f_m0_im_r <= e_m0_im_r;
    f_m1_re_r <= e_m1_re_r;
    f_m1_im_r <= e_m1_im_r;
  end

  // g: weighted terms
  always_ff @(posedge i_clk) begin
    g_span_re_r <= SUM_W'(f_h01_r) * SUM_W'(f_span_re_r);
    g_span_im_r <= SUM_W'(f_h01_r) * SUM_W'(f_span_im_r);
    g_m0_re_r   <= SUM_W'(f_h10_r) * SUM_W'(f_m0_re_r);
    g_m0_im_r   <= SUM_W'(f_h10_r) * SUM_W'(f_m0_im_r);
    g_m1_re_r   <= SUM_W'(f_h11_r) * SUM_W'(f_m1_re_r);
    g_m1_im_r   <= SUM_W'(f_h11_r) * SUM_W'(f_m1_im_r);
  end

  // h: sum
  always_ff @(posedge i_clk) begin
    h_total_re_r <= g_span_re_r + g_m0_re_r + g_m1_re_r + $signed(SUM_W'(ROUND_HALF));
    h_total_im_r <= g_span_im_r + g_m0_im_r + g_m1_im_r + $signed(SUM_W'(ROUND_HALF));
  end

  // A cubic can overshoot its end values, so the fill is saturated.
  assign fill_re = SUM_W'(start_pipe_r[FILL_STAGES-1].re) + (h_total_re_r >>> SLOPE_FRAC);
  assign fill_im = SUM_W'(start_pipe_r[FILL_STAGES-1].im) + (h_total_im_r >>> SLOPE_FRAC);

  // re and im swapped, so the forward transform computes the inverse
  always_ff @(posedge i_clk) begin
    if (guard_pipe_r[FILL_STAGES-1]) begin
      fft_re_r <= saturate_tap(fill_im);
      fft_im_r <= saturate_tap(fill_re);
    end else begin
      fft_re_r <= value_pipe_r[FILL_STAGES-1].im;
      fft_im_r <= value_pipe_r[FILL_STAGES-1].re;
    end
  end

  assign o_tag_valid = starting;
  assign o_tag = tag_r;
  assign o_fft_valid = fft_valid_r;
  assign o_fft_first = fft_first_r;
  assign o_fft_re = fft_re_r;
  assign o_fft_im = fft_im_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delayed_valid |-> zc_ready);

  // an antenna's pilot arrives on consecutive cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pilot_valid && i_pilot_sc != '0 |-> $past(
      i_pilot_valid
  ) && $past(
      i_pilot_sc
  ) == i_pilot_sc - 1'b1);

  // the next antenna starts after the inverse transform has taken the previous one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starting |-> !active_r);

  // slopes are ready before the block copies them
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_start |-> !divide_busy_r);

endmodule
