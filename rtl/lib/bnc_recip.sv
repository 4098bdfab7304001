module bnc_recip #(
    parameter int IN_WIDTH = 24,
    parameter int OUT_WIDTH = 18,
    parameter int SEED_BITS = 8,
    localparam int SHIFT_WIDTH = $clog2(IN_WIDTH + OUT_WIDTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [IN_WIDTH-1:0] i_value,
    output logic o_valid,
    output logic [OUT_WIDTH-1:0] o_mantissa,
    output logic [SHIFT_WIDTH-1:0] o_shift,
    output logic o_zero
);

  localparam int LATENCY = 5;
  localparam int ZEROS_WIDTH = $clog2(IN_WIDTH + 1);
  localparam int SEED_WIDTH = SEED_BITS + 4;
  localparam int DIFF_FRACTION = OUT_WIDTH + 4;
  localparam int DIFF_WIDTH = DIFF_FRACTION + 1;
  localparam int PRODUCT_WIDTH = IN_WIDTH + SEED_WIDTH;
  localparam int NEWTON_WIDTH = SEED_WIDTH + DIFF_WIDTH;
  localparam int ROUND_SHIFT = SEED_WIDTH + DIFF_FRACTION - OUT_WIDTH;
  localparam int ROUNDED_WIDTH = NEWTON_WIDTH - ROUND_SHIFT;
  localparam int SHIFT_BASE = IN_WIDTH - 1 + OUT_WIDTH;

  typedef logic [ZEROS_WIDTH-1:0] zeros_t;

  logic [LATENCY-1:0] valid_r;
  zeros_t zeros;
  logic all_zero;
  logic [IN_WIDTH-1:0] normal_r;
  logic [IN_WIDTH-1:0] normal_seed_r;
  zeros_t zeros_r[LATENCY-1];
  logic zero_r[LATENCY-1];
  logic [SEED_WIDTH-1:0] seed;
  logic [SEED_WIDTH-1:0] seed_r;
  logic [SEED_WIDTH-1:0] seed_product_r;
  logic [PRODUCT_WIDTH-1:0] product_r;
  logic [DIFF_WIDTH-1:0] difference;
  logic [NEWTON_WIDTH-1:0] newton_r;
  logic [ROUNDED_WIDTH-1:0] rounded;
  logic [OUT_WIDTH-1:0] mantissa_r;
  logic [SHIFT_WIDTH-1:0] shift_r;
  logic out_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // normalize
  bnc_lzc #(
      .WIDTH(IN_WIDTH)
  ) u_lzc (
      .i_value(i_value),
      .o_count(zeros),
      .o_all_zero(all_zero)
  );

  always_ff @(posedge i_clk) begin
    normal_r   <= i_value << zeros;
    zeros_r[0] <= zeros;
    zero_r[0]  <= all_zero;
  end

  // seed lookup
  bnc_recip_seed #(
      .SEED_BITS (SEED_BITS),
      .SEED_WIDTH(SEED_WIDTH)
  ) u_seed (
      .i_index(normal_r[IN_WIDTH-2-:SEED_BITS]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    seed_r <= seed;
    normal_seed_r <= normal_r;
  end

  // m * r0
  always_ff @(posedge i_clk) begin
    product_r <= PRODUCT_WIDTH'(normal_seed_r) * PRODUCT_WIDTH'(seed_r);
    seed_product_r <= seed_r;
  end

  // r0 * (2 - m * r0), with the ones' complement standing in for 2 - m * r0
  assign difference = DIFF_WIDTH'(~product_r >> (PRODUCT_WIDTH - DIFF_WIDTH));

  always_ff @(posedge i_clk) begin
    newton_r <= NEWTON_WIDTH'(seed_product_r) * NEWTON_WIDTH'(difference);
  end

  // round half up
  assign rounded = ROUNDED_WIDTH'(((newton_r >> (ROUND_SHIFT - 1)) + 1'b1) >> 1);

  always_ff @(posedge i_clk) begin
    if (zero_r[LATENCY-2]) begin
      mantissa_r <= '1;
      shift_r <= '0;
    end else begin
      mantissa_r <= rounded[OUT_WIDTH-1:0];
      shift_r <= SHIFT_BASE[SHIFT_WIDTH-1:0] - SHIFT_WIDTH'(zeros_r[LATENCY-2]);
    end
    out_zero_r <= zero_r[LATENCY-2];
  end

  for (genvar stage = 1; stage < LATENCY - 1; stage++) begin : g_delay
    always_ff @(posedge i_clk) begin
      zeros_r[stage] <= zeros_r[stage-1];
      zero_r[stage]  <= zero_r[stage-1];
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_mantissa = mantissa_r;
  assign o_shift = shift_r;
  assign o_zero = out_zero_r;

  // assertions
  if (IN_WIDTH < SEED_BITS + 1 || PRODUCT_WIDTH < DIFF_WIDTH) begin : g_width_check
    $error("bnc_recip needs IN_WIDTH > SEED_BITS and IN_WIDTH + SEED_BITS > OUT_WIDTH");
  end

  localparam logic [ROUNDED_WIDTH-OUT_WIDTH:0] LEADING_ONE = 1;

  logic normalized;

  assign normalized = zero_r[LATENCY-2] || rounded[ROUNDED_WIDTH-1:OUT_WIDTH-1] == LEADING_ONE;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || $past(i_valid, LATENCY));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[LATENCY-2] || normalized);

endmodule
