module bnc_demap_lane
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  det_lane_t i_lane,
    output logic      o_valid,
    output llr_lane_t o_lane
);

  localparam int AXES = 2;
  localparam int AXIS_BITS = QM_MAX / 2;
  localparam int LEVELS = 1 << (AXIS_BITS - 1);
  localparam int SET_SIZE = LEVELS / 2;
  localparam int SCALE_W = 18;
  localparam int SCALE_PRODUCT_W = BIAS_W + SCALE_W;
  localparam int SPACING_FRAC = 16;
  localparam int SPACING_DROP = BIAS_FRAC + SCALE_W - SPACING_FRAC;
  localparam int SPACING_W = 17;
  localparam int MAGNITUDE_W = SYM_W;
  localparam int P_W = MAGNITUDE_W + SPACING_W;
  localparam int Q_W = 2 * SPACING_W;
  localparam int TERM_W = 42;
  localparam int DIST_W = TERM_W + 1;
  localparam int DIFF_W = DIST_W + 1;
  localparam int RECIP_SHIFT_W = 6;
  localparam int RECIP_W = 18;
  localparam int LINEAR_SHIFT = 2 * SPACING_FRAC + 1 - (SYM_FRAC + SPACING_FRAC);
  localparam int SCALED_W = 9;
  localparam int SCALED_MAX = (1 << SCALED_W) - 1;
  localparam int FINAL_W = SCALED_W + RECIP_W;
  localparam int FINAL_DROP = 21;
  localparam int SCALED_SHIFT = FINAL_DROP - (2 * SPACING_FRAC - 1 - NOISE_FRAC);
  localparam int LLR_MAX = 31;
  localparam int LAST_STAGE = 12;
  localparam int RECIP_LATENCY = 5;

  typedef logic [SPACING_W-1:0] spacing_t;
  typedef logic [P_W-1:0] p_t;
  typedef logic [Q_W-1:0] q_t;
  typedef logic [TERM_W-1:0] term_t;
  typedef logic signed [DIST_W-1:0] dist_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [DIFF_W-1:0] magnitude_t;
  typedef logic [1:0] order_t;

  // level spacing per modulation, 2^18 / sqrt(2, 10, 42, 170)
  function automatic logic [SCALE_W-1:0] level_scale(input order_t order);
    case (order)
      2'd0: return 18'd185364;
      2'd1: return 18'd82897;
      2'd2: return 18'd40450;
      default: return 18'd20106;
    endcase
  endfunction

  function automatic order_t order_of(input logic [3:0] bits);
    case (bits)
      4'd2: return 2'd0;
      4'd4: return 2'd1;
      4'd6: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // magnitude index (m = 2 i + 1) of slot s of the set of axis bit j with value v,
  // sets smaller than four repeat their members
  function automatic logic [2:0] set_member(input order_t order, input int bit_index,
                                            input int value, input int slot);
    logic [2:0] member;
    member = '0;
    case (order)
      2'd1: begin
        if (bit_index == 1) member = 3'(value);
      end
      2'd2: begin
        if (bit_index == 1) member = 3'(2 * value + slot % 2);
        if (bit_index == 2) member = (value == 0) ? 3'(1 + slot % 2) : 3'(3 * (slot % 2));
      end
      2'd3: begin
        if (bit_index == 1) member = 3'(4 * value + slot);
        if (bit_index == 2) begin
          member = (value == 0) ? 3'(2 + slot) : ((slot < 2) ? 3'(slot) : 3'(slot + 4));
        end
        if (bit_index == 3) begin
          case (slot)
            0: member = (value == 0) ? 3'd1 : 3'd0;
            1: member = (value == 0) ? 3'd2 : 3'd3;
            2: member = (value == 0) ? 3'd5 : 3'd4;
            default: member = (value == 0) ? 3'd6 : 3'd7;
          endcase
        end
      end
      default: member = '0;
    endcase
    return member;
  endfunction

  // input and pass-through fields
  logic [LAST_STAGE:0] valid_r;
  det_lane_t lane_r;
  llr_lane_t [LAST_STAGE-2:0] meta_r;
  order_t [LAST_STAGE-2:0] order_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST_STAGE-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      lane_r <= i_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= '{
        rewritten: lane_r.rewritten,
        valid: lane_r.valid,
        cw: lane_r.cw,
        job: lane_r.job,
        extra: lane_r.extra,
        bits: lane_r.bits,
        column: lane_r.column,
        columns: lane_r.columns,
        last: lane_r.last,
        llr: '0
    };
    order_r[0] <= order_of(lane_r.bits);
    for (int stage = 1; stage < LAST_STAGE - 1; stage++) begin
      meta_r[stage]  <= meta_r[stage-1];
      order_r[stage] <= order_r[stage-1];
    end
  end

  // reciprocal of the effective noise, ready for the scaling stage
  logic recip_valid;
  logic [RECIP_W-1:0] recip_mantissa;
  logic [RECIP_SHIFT_W-1:0] recip_shift;
  logic recip_zero;

  bnc_recip #(
      .IN_WIDTH (NOISE_W),
      .OUT_WIDTH(RECIP_W),
      .SEED_BITS(8)
  ) u_recip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (valid_r[0]),
      .i_value   (lane_r.noise),
      .o_valid   (recip_valid),
      .o_mantissa(recip_mantissa),
      .o_shift   (recip_shift),
      .o_zero    (recip_zero)
  );

  // stage 1: spacing product and magnitudes
  logic [SCALE_PRODUCT_W-1:0] scale_product_r;
  logic [AXES-1:0][MAGNITUDE_W-1:0] magnitude_1_r;
  logic [AXES-1:0] negative_r[8];

  always_ff @(posedge i_clk) begin
    scale_product_r <= SCALE_PRODUCT_W'(lane_r.bias) * SCALE_PRODUCT_W'(level_scale(
        order_of(lane_r.bits)
    ));
    magnitude_1_r[0] <= lane_r.s_re[SYM_W-1] ? MAGNITUDE_W'(-lane_r.s_re) : MAGNITUDE_W'(lane_r.s_re);
    magnitude_1_r[1] <= lane_r.s_im[SYM_W-1] ? MAGNITUDE_W'(-lane_r.s_im) : MAGNITUDE_W'(lane_r.s_im);
    negative_r[0] <= {lane_r.s_im[SYM_W-1], lane_r.s_re[SYM_W-1]};
    for (int stage = 1; stage < 8; stage++) begin
      negative_r[stage] <= negative_r[stage-1];
    end
  end

  // stage 2: spacing a, rounded to 16 fraction bits
  spacing_t spacing_r;
  logic [AXES-1:0][MAGNITUDE_W-1:0] magnitude_2_r;

  always_ff @(posedge i_clk) begin
    spacing_r <= SPACING_W'((scale_product_r + SCALE_PRODUCT_W'(1 << (SPACING_DROP - 1))) >>
                            SPACING_DROP);
    magnitude_2_r <= magnitude_1_r;
  end

  // stage 3: p = |r| a and q = a^2
  p_t [AXES-1:0] p_r;
  q_t q_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      p_r[axis] <= p_t'(magnitude_2_r[axis]) * p_t'(spacing_r);
    end
    q_r <= q_t'(spacing_r) * q_t'(spacing_r);
  end

  // stage 4: q m^2 and 32 p m for m = 1, 3, ..., 15
  term_t [LEVELS-1:0] square_term_r;
  term_t [AXES-1:0][LEVELS-1:0] linear_term_r;

  always_ff @(posedge i_clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      square_term_r[level] <= term_t'(q_r) * term_t'((2 * level + 1) * (2 * level + 1));
      for (int axis = 0; axis < AXES; axis++) begin
        linear_term_r[axis][level] <= (term_t'(p_r[axis]) << LINEAR_SHIFT) * term_t'(2 * level + 1);
      end
    end
  end

  // stage 5: f(m) = q m^2 - 32 p m, and q + 32 p for the far side of the sign bit
  dist_t [AXES-1:0][LEVELS-1:0] distance_r;
  dist_t [AXES-1:0] far_r[3];

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int level = 0; level < LEVELS; level++) begin
        distance_r[axis][level] <= dist_t'(square_term_r[level]) -
            dist_t'(linear_term_r[axis][level]);
      end
      far_r[0][axis] <= dist_t'(square_term_r[0]) + dist_t'(linear_term_r[axis][0]);
    end
    far_r[1] <= far_r[0];
    far_r[2] <= far_r[1];
  end

  function automatic dist_t min2(input dist_t left, input dist_t right);
    return (right < left) ? right : left;
  endfunction

  // stage 6: pairs within each set, stage 7: minimum of each set
  dist_t [AXES-1:0][AXIS_BITS-1:1][1:0][1:0] pair_min_r;
  dist_t [AXES-1:0][AXIS_BITS-1:1][1:0] set_min_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int bit_index = 1; bit_index < AXIS_BITS; bit_index++) begin
        for (int value = 0; value < 2; value++) begin
          for (int pair = 0; pair < SET_SIZE / 2; pair++) begin
            pair_min_r[axis][bit_index][value][pair] <= min2(
                distance_r[axis][set_member(
                    order_r[4], bit_index, value, 2*pair
                )],
                distance_r[axis][set_member(
                    order_r[4], bit_index, value, 2*pair+1)]
            );
          end
          set_min_r[axis][bit_index][value] <= min2(
              pair_min_r[axis][bit_index][value][0], pair_min_r[axis][bit_index][value][1]
          );
        end
      end
    end
  end

  // stage 8: differences, the sign bit as a magnitude with the sign of r
  diff_t [AXES-1:0][AXIS_BITS-1:1] difference_r;
  magnitude_t [AXES-1:0] sign_magnitude_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int bit_index = 1; bit_index < AXIS_BITS; bit_index++) begin
        difference_r[axis][bit_index] <= diff_t'(set_min_r[axis][bit_index][1]) -
            diff_t'(set_min_r[axis][bit_index][0]);
      end
      // both candidates are formed beside the compare to keep one adder in the path
      sign_magnitude_r[axis] <= (set_min_r[axis][1][1] < set_min_r[axis][1][0]) ?
          magnitude_t'(diff_t'(far_r[2][axis]) - diff_t'(set_min_r[axis][1][1])) :
          magnitude_t'(diff_t'(far_r[2][axis]) - diff_t'(set_min_r[axis][1][0]));
    end
  end

  // stage 9: sign and magnitude of every difference
  magnitude_t [AXES-1:0][AXIS_BITS-1:0] magnitude_r;
  logic [AXES-1:0][AXIS_BITS-1:0] llr_negative_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      magnitude_r[axis][0] <= sign_magnitude_r[axis];
      llr_negative_r[axis][0] <= negative_r[7][axis];
      for (int bit_index = 1; bit_index < AXIS_BITS; bit_index++) begin
        magnitude_r[axis][bit_index] <= difference_r[axis][bit_index] < 0 ?
            magnitude_t'(-difference_r[axis][bit_index]) : magnitude_t'(difference_r[axis][bit_index]);
        llr_negative_r[axis][bit_index] <= difference_r[axis][bit_index] < 0;
      end
    end
  end

  // reciprocal delayed to the scaling stage
  logic [RECIP_W-1:0] mantissa_r[5];
  logic [RECIP_SHIFT_W-1:0] shift_r[5];
  logic zero_r[6];

  always_ff @(posedge i_clk) begin
    mantissa_r[0] <= recip_mantissa;
    shift_r[0] <= recip_shift;
    zero_r[0] <= recip_zero;
    for (int stage = 1; stage < 5; stage++) begin
      mantissa_r[stage] <= mantissa_r[stage-1];
      shift_r[stage] <= shift_r[stage-1];
    end
    for (int stage = 1; stage < 6; stage++) begin
      zero_r[stage] <= zero_r[stage-1];
    end
  end

  // stage 10: |D| / 2^(s - 14), clamped
  logic [AXES-1:0][AXIS_BITS-1:0][SCALED_W-1:0] scaled_r;
  logic [AXES-1:0][AXIS_BITS-1:0] nonzero_r;
  logic [AXES-1:0][AXIS_BITS-1:0] scaled_negative_r;

  magnitude_t [AXES-1:0][AXIS_BITS-1:0] moved;

  always_comb begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
        moved[axis][bit_index] = magnitude_r[axis][bit_index] >>
            (shift_r[3] - RECIP_SHIFT_W'(SCALED_SHIFT));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
        scaled_r[axis][bit_index] <= (moved[axis][bit_index] > magnitude_t'(SCALED_MAX)) ?
            SCALED_W'(SCALED_MAX) : SCALED_W'(moved[axis][bit_index]);
        nonzero_r[axis][bit_index] <= magnitude_r[axis][bit_index] != '0;
        scaled_negative_r[axis][bit_index] <= llr_negative_r[axis][bit_index];
      end
    end
  end

  // stage 11: times the mantissa
  logic [AXES-1:0][AXIS_BITS-1:0][FINAL_W-1:0] final_r;
  logic [AXES-1:0][AXIS_BITS-1:0] final_nonzero_r;
  logic [AXES-1:0][AXIS_BITS-1:0] final_negative_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
        final_r[axis][bit_index] <= FINAL_W'(scaled_r[axis][bit_index]) * FINAL_W'(mantissa_r[4]);
      end
    end
    final_nonzero_r  <= nonzero_r;
    final_negative_r <= scaled_negative_r;
  end

  // stage 12: round, saturate, sign, and zero the bits above Qm
  function automatic logic [LLR_W-1:0] llr_value(input logic [FINAL_W-1:0] product,
                                                 input logic nonzero, input logic negative,
                                                 input logic zero_noise);
    logic [FINAL_W:0] rounded;
    logic [LLR_W-1:0] magnitude;
    rounded   = ((FINAL_W + 1)'(product) + (FINAL_W + 1)'(1 << (FINAL_DROP - 1))) >> FINAL_DROP;
    magnitude = (rounded > (FINAL_W + 1)'(LLR_MAX)) ? LLR_W'(LLR_MAX) : LLR_W'(rounded);
    if (zero_noise) begin
      magnitude = nonzero ? LLR_W'(LLR_MAX) : '0;
    end
    return negative ? -magnitude : magnitude;
  endfunction

  logic [QM_MAX-1:0][LLR_W-1:0] llrs;

  always_comb begin
    llrs = '0;
    for (int axis = 0; axis < AXES; axis++) begin
      for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
        if (bit_index <= int'(order_r[LAST_STAGE-2])) begin
          llrs[2*bit_index+axis] = llr_value(
            final_r[axis][bit_index],
            final_nonzero_r[axis][bit_index],
            final_negative_r[axis][bit_index],
            zero_r[5]
          );
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_r[LAST_STAGE-2].valid) begin
      o_lane <= meta_r[LAST_STAGE-2];
      o_lane.llr <= llrs;
    end else begin
      o_lane <= '0;
    end
  end

  assign o_valid = valid_r[LAST_STAGE];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid |-> valid_r[RECIP_LATENCY]);

endmodule
