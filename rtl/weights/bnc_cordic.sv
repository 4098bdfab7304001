module bnc_cordic
  import bnc_weights_pkg::*;
#(
    parameter bit VECTORING = 1'b1,
    parameter bit PREROTATE = 1'b1,
    parameter bit COMPENSATE = 1'b1,
    parameter int IO_W = 24,
    parameter int IN_FRAC = 21,
    parameter int OUT_FRAC = 21,
    parameter int SIDE_W = 1,
    localparam int LATENCY = 1 + CORDIC_ITER + (COMPENSATE ? 2 : 1)
) (
    input  logic                      i_clk,
    input  logic                      i_advance,
    input  logic signed [   IO_W-1:0] i_x,
    input  logic signed [   IO_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_z,
    input  logic        [ SIDE_W-1:0] i_side,
    output logic signed [   IO_W-1:0] o_x,
    output logic signed [   IO_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_z,
    output logic        [ SIDE_W-1:0] o_side
);

  localparam int FRAC = IN_FRAC + CORDIC_GUARD;
  localparam int PRODUCT_W = CORDIC_W + KINV_FRAC + 1;
  localparam int PRODUCT_FRAC = FRAC + KINV_FRAC;

  typedef logic signed [CORDIC_W-1:0] value_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  localparam angle_t QUARTER = angle_t'(1) <<< (ANGLE_W - 2);

  // atan(2^-i) with pi at 2^25
  localparam angle_t ATAN[CORDIC_ITER] = '{
      26'd8388608,
      26'd4952084,
      26'd2616545,
      26'd1328199,
      26'd666677,
      26'd333664,
      26'd166872,
      26'd83441,
      26'd41721,
      26'd20861,
      26'd10430,
      26'd5215,
      26'd2608,
      26'd1304,
      26'd652,
      26'd326,
      26'd163,
      26'd81,
      26'd41,
      26'd20,
      26'd10,
      26'd5,
      26'd3,
      26'd1
  };

  function automatic logic signed [IO_W-1:0] round_out(input logic signed [PRODUCT_W-1:0] value,
                                                       input int shift);
    logic signed [PRODUCT_W-1:0] rounded;
    logic signed [PRODUCT_W-1:0] out_max;
    logic signed [PRODUCT_W-1:0] half;
    out_max = PRODUCT_W'({1'b0, {(IO_W - 1) {1'b1}}});
    half = '0;
    half[shift-1] = 1'b1;
    rounded = (value + half) >>> shift;
    if (rounded > out_max) begin
      return {1'b0, {(IO_W - 1) {1'b1}}};
    end else if (rounded < -out_max - 1) begin
      return {1'b1, {(IO_W - 1) {1'b0}}};
    end
    return rounded[IO_W-1:0];
  endfunction

  value_t x_in;
  value_t y_in;
  // packed and written by one process, so that synthesis keeps the stages as
  // plain registers and infers no memory
  value_t [CORDIC_ITER:0] x_nxt;
  value_t [CORDIC_ITER:0] y_nxt;
  angle_t [CORDIC_ITER:0] z_nxt;
  value_t [CORDIC_ITER:0] x_r;
  value_t [CORDIC_ITER:0] y_r;
  angle_t [CORDIC_ITER:0] z_r;
  logic [LATENCY-1:0][SIDE_W-1:0] side_r;

  assign x_in = value_t'(i_x) <<< (FRAC - IN_FRAC);
  assign y_in = value_t'(i_y) <<< (FRAC - IN_FRAC);

  always_comb begin
    // quadrant correction
    x_nxt[0] = x_in;
    y_nxt[0] = y_in;
    z_nxt[0] = i_z;
    if (PREROTATE && VECTORING && x_in < 0) begin
      if (y_in >= 0) begin
        x_nxt[0] = y_in;
        y_nxt[0] = -x_in;
        z_nxt[0] = QUARTER;
      end else begin
        x_nxt[0] = -y_in;
        y_nxt[0] = x_in;
        z_nxt[0] = -QUARTER;
      end
    end else if (PREROTATE && !VECTORING && i_z > QUARTER) begin
      x_nxt[0] = -y_in;
      y_nxt[0] = x_in;
      z_nxt[0] = i_z - QUARTER;
    end else if (PREROTATE && !VECTORING && i_z < -QUARTER) begin
      x_nxt[0] = y_in;
      y_nxt[0] = -x_in;
      z_nxt[0] = i_z + QUARTER;
    end else if (VECTORING) begin
      z_nxt[0] = '0;
    end

    // micro-rotations, one adder per value with the direction as carry in
    for (int i = 0; i < CORDIC_ITER; i++) begin
      value_t x_shifted;
      value_t y_shifted;
      logic   clockwise;
      x_shifted  = value_t'(x_r[i]) >>> i;
      y_shifted  = value_t'(y_r[i]) >>> i;
      clockwise  = VECTORING ? !y_r[i][CORDIC_W-1] : z_r[i][ANGLE_W-1];
      x_nxt[i+1] = x_r[i] + (y_shifted ^ {CORDIC_W{!clockwise}}) + CORDIC_W'(!clockwise);
      y_nxt[i+1] = y_r[i] + (x_shifted ^ {CORDIC_W{clockwise}}) + CORDIC_W'(clockwise);
      z_nxt[i+1] = z_r[i] + (clockwise ? ATAN[i] : -ATAN[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      x_r <= x_nxt;
      y_r <= y_nxt;
      z_r <= z_nxt;
    end
  end

  // gain compensation and rounding
  value_t x_last;
  value_t y_last;
  angle_t z_last;

  assign x_last = x_r[CORDIC_ITER];
  assign y_last = y_r[CORDIC_ITER];
  assign z_last = z_r[CORDIC_ITER];

  if (COMPENSATE) begin : g_compensate
    product_t x_product_r;
    product_t y_product_r;
    angle_t z_hold_r;
    logic signed [IO_W-1:0] x_out_r;
    logic signed [IO_W-1:0] y_out_r;
    angle_t z_out_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        x_product_r <= product_t'(x_last) * product_t'(signed'({1'b0, CORDIC_KINV}));
        y_product_r <= product_t'(y_last) * product_t'(signed'({1'b0, CORDIC_KINV}));
        z_hold_r <= z_last;
        x_out_r <= round_out(x_product_r, PRODUCT_FRAC - OUT_FRAC);
        y_out_r <= round_out(y_product_r, PRODUCT_FRAC - OUT_FRAC);
        z_out_r <= z_hold_r;
      end
    end

    assign o_x = x_out_r;
    assign o_y = y_out_r;
    assign o_z = z_out_r;
  end else begin : g_plain
    logic signed [IO_W-1:0] x_out_r;
    logic signed [IO_W-1:0] y_out_r;
    angle_t z_out_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        x_out_r <= round_out(product_t'(x_last), FRAC - OUT_FRAC);
        y_out_r <= round_out(product_t'(y_last), FRAC - OUT_FRAC);
        z_out_r <= z_last;
      end
    end

    assign o_x = x_out_r;
    assign o_y = y_out_r;
    assign o_z = z_out_r;
  end

  // sideband
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      side_r[0] <= i_side;
      for (int stage = 1; stage < LATENCY; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  assign o_side = side_r[LATENCY-1];

  // assertions
  if (FRAC - OUT_FRAC < 1 || OUT_FRAC > FRAC) begin : g_format_check
    $error("bnc_cordic needs OUT_FRAC below IN_FRAC + CORDIC_GUARD");
  end

endmodule
