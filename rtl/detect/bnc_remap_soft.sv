module bnc_remap_soft
  import bnc_pkg::*;
  import bnc_remap_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic        [       3:0] i_bits,
    input  extrinsic_t  [QM_MAX-1:0] i_extrinsic,
    input  remap_tag_t               i_tag,
    output logic                     o_valid,
    output remap_tag_t               o_tag,
    output soft_value_t              o_data
);

  localparam int LEVELS = QM_MAX / 2 - 1;
  localparam int STAGES = 14;
  localparam int AXES = 2;
  localparam int AXIS_BITS = QM_MAX / 2;
  localparam int PRODUCT_W = 32;
  localparam int SCALED_W = 36;
  localparam int SUM_W = 37;
  localparam int VAR_SUM_W = 21;
  localparam int SCALE_W = 17;

  typedef logic signed [EXP_W:0] expect_t;
  typedef logic signed [EXP2_W:0] expect2_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [MEAN_W:0] mean_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [SOFT_W-1:0] symbol_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SUM_W-1:0] wide_t;

  // 1/sqrt(norm) and 1/norm in units of 2^-16, by axis bits k
  localparam logic [3:0][SCALE_W-1:0] MEAN_SCALE = {17'd5026, 17'd10112, 17'd20724, 17'd46341};
  localparam logic [3:0][SCALE_W-1:0] VAR_SCALE = {17'd386, 17'd1560, 17'd6554, 17'd32768};

  function automatic g_t tanh_half(input extrinsic_t value);
    logic [APP_W-1:0] magnitude;
    logic [  G_W-1:0] g;
    magnitude = value[APP_W-1] ? APP_W'(-value) : APP_W'(value);
    if (value == extrinsic_t'(-128) || magnitude >= APP_W'(8)) begin
      g = G_W'(G_ONE);
    end else begin
      g = G_W'(magnitude) * G_W'(16) - G_W'(magnitude) * G_W'(magnitude);
    end
    return value[APP_W-1] ? -g_t'(g) : g_t'(g);
  endfunction

  logic [STAGES-1:0] valid_r;
  remap_tag_t [STAGES-1:0] tag_r;
  logic [STAGES-1:0][1:0] k_r;

  // stage 1 input, stage 2 tanh approximation
  extrinsic_t [QM_MAX-1:0] extrinsic_r;
  g_t [AXES-1:0][AXIS_BITS-1:0] g_r;

  // stages 3 to 8, three levels of product and sum
  expect_t [LEVELS-1:0][AXES-1:0] expect_r;
  expect2_t [LEVELS-1:0][AXES-1:0] expect2_r;
  product_t [LEVELS-1:0][AXES-1:0] product_r;
  g_t [LEVELS-1:0][AXES-1:0][AXIS_BITS-1:0] g_pipe_r;

  // stages 9 to 14
  product_t [AXES-1:0] amplitude_r;
  expect2_t [2:0][AXES-1:0] second_r;
  mean_t [AXES-1:0] mean_r;
  scaled_t [AXES-1:0] mean_scaled_r;
  scaled_t [AXES-1:0] mean_square_r;
  symbol_t [AXES-1:0] symbol_r;
  symbol_t [AXES-1:0] symbol_hold_r;
  symbol_t [AXES-1:0] symbol_out_r;
  sum_t variance_sum_r;
  logic [VAR_SUM_W+SCALE_W-1:0] variance_scaled_r;
  logic [SOFT_VAR_W-1:0] variance_r;
  logic [VAR_SUM_W-1:0] variance_clip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[STAGES-2:0], i_tag};
    k_r   <= {k_r[STAGES-2:0], 2'(i_bits[3:1] - 1'b1)};
  end

  // tanh(L / 4) approximated as G(x) with x = L / 2
  always_ff @(posedge i_clk) begin
    extrinsic_r <= i_extrinsic;
    for (int axis = 0; axis < AXES; axis++) begin
      for (int n = 0; n < AXIS_BITS; n++) begin
        g_r[axis][n] <= tanh_half(extrinsic_r[2*n+axis]);
      end
    end
  end

  // E[t] and E[t^2] from the innermost axis bit outwards, 18 fraction bits
  for (genvar level = LEVELS - 1; level >= 0; level--) begin : g_level
    // level handles axis bit n = level + 1, active when n < k
    localparam int N = level + 1;
    localparam int PRODUCT_STAGE = 3 + 2 * (LEVELS - 1 - level);

    expect_t [AXES-1:0] expect_hold_r;
    expect2_t [AXES-1:0] expect2_hold_r;
    g_t [AXES-1:0][AXIS_BITS-1:0] g_hold_r;
    logic [1:0] k;
    logic [2:0] shift;
    expect_t [AXES-1:0] expect_in;
    expect2_t [AXES-1:0] expect2_in;
    g_t [AXES-1:0][AXIS_BITS-1:0] g_in;

    if (level == LEVELS - 1) begin : g_innermost
      always_comb begin
        for (int axis = 0; axis < AXES; axis++) begin
          expect_in[axis]  = expect_t'(1 << EXP_FRAC);
          expect2_in[axis] = expect2_t'(1 << EXP_FRAC);
        end
      end
      assign g_in = g_r;
    end else begin : g_outer
      assign expect_in = expect_r[level+1];
      assign expect2_in = expect2_r[level+1];
      assign g_in = g_pipe_r[level+1];
    end

    assign k = k_r[PRODUCT_STAGE-1];
    assign shift = 3'(k) + 1'b1 - 3'(N);

    always_ff @(posedge i_clk) begin
      for (int axis = 0; axis < AXES; axis++) begin
        product_r[level][axis] <= product_t'(g_in[axis][N]) * product_t'(expect_in[axis]);
        expect_hold_r[axis] <= expect_in[axis];
        expect2_hold_r[axis] <= expect2_in[axis];
        g_hold_r[axis] <= g_in[axis];
      end
    end

    always_ff @(posedge i_clk) begin
      for (int axis = 0; axis < AXES; axis++) begin
        g_pipe_r[level][axis] <= g_hold_r[axis];
        if (N <= int'(k)) begin
          expect_r[level][axis] <= expect_t'(wide_t'(1 << (EXP_FRAC + int'(shift))) -
              (wide_t'(product_r[level][axis]) >>> 6));
          expect2_r[level][axis] <= expect2_t'(wide_t'(1 << (EXP_FRAC + 2 * int'(shift))) -
              ((wide_t'(product_r[level][axis]) >>> 6) <<< (int'(shift) + 1)) +
              wide_t'(expect2_hold_r[axis]));
        end else begin
          expect_r[level][axis]  <= expect_hold_r[axis];
          expect2_r[level][axis] <= expect2_hold_r[axis];
        end
      end
    end
  end

  // mean amplitude, rounded to 12 fraction bits
  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      amplitude_r[axis] <= product_t'(g_pipe_r[0][axis][0]) * product_t'(expect_r[0][axis]);
      second_r[0][axis] <= expect2_r[0][axis];
      mean_r[axis] <= (MEAN_W + 1)'((amplitude_r[axis] + product_t'(2048)) >>> 12);
      second_r[1][axis] <= second_r[0][axis];
    end
  end

  // scaled mean and squared mean
  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      mean_scaled_r[axis] <= scaled_t'(mean_r[axis]) * scaled_t'($signed(
          {1'b0, MEAN_SCALE[k_r[9]]}
      ));
      mean_square_r[axis] <= scaled_t'(mean_r[axis]) * scaled_t'(mean_r[axis]);
      second_r[2][axis] <= second_r[1][axis];
    end
  end

  // symbol and variance sum
  always_comb begin
    scaled_t rounded;
    for (int axis = 0; axis < AXES; axis++) begin
      rounded = (mean_scaled_r[axis] + scaled_t'(1 << 21)) >>> 22;
      if (rounded > scaled_t'(127)) begin
        symbol_r[axis] = SOFT_W'(127);
      end else if (rounded < scaled_t'(-128)) begin
        symbol_r[axis] = SOFT_W'(-128);
      end else begin
        symbol_r[axis] = SOFT_W'(rounded);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_t sum;
    sum_t axis_variance;
    sum = '0;
    for (int axis = 0; axis < AXES; axis++) begin
      axis_variance = (sum_t'(second_r[2][axis]) <<< 6) - sum_t'(mean_square_r[axis]);
      if (axis_variance > 0) begin
        sum = sum + axis_variance;
      end
    end
    variance_sum_r <= sum;
    symbol_hold_r  <= symbol_r;
  end

  // variance scaled by 1/norm into 5 fraction bits
  assign variance_clip = (variance_sum_r >>> 12) > sum_t'((1 << VAR_SUM_W) - 1) ?
      VAR_SUM_W'((1 << VAR_SUM_W) - 1) : VAR_SUM_W'(variance_sum_r >>> 12);

  always_ff @(posedge i_clk) begin
    variance_scaled_r <= (VAR_SUM_W + SCALE_W)'(variance_clip) * (VAR_SUM_W + SCALE_W)'(VAR_SCALE[k_r[11]]);
    symbol_out_r <= symbol_hold_r;
  end

  always_ff @(posedge i_clk) begin
    logic [VAR_SUM_W+SCALE_W-1:0] rounded;
    rounded = (variance_scaled_r + (VAR_SUM_W + SCALE_W)'(1 << 22)) >> 23;
    variance_r <= rounded > (VAR_SUM_W + SCALE_W)'(63) ? SOFT_VAR_W'(63) : SOFT_VAR_W'(rounded);
    o_data.re  <= symbol_out_r[0];
    o_data.im  <= symbol_out_r[1];
  end

  assign o_data.variance = variance_r;
  assign o_valid = valid_r[STAGES-1];
  assign o_tag = tag_r[STAGES-1];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_bits inside {4'd2, 4'd4, 4'd6, 4'd8});

endmodule
