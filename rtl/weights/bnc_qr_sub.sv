module bnc_qr_sub
  import bnc_weights_pkg::*;
#(
    parameter int TAG_W = 4
) (
    input  logic                     i_clk,
    input  logic                     i_advance,
    input  logic signed [MANT_W-1:0] i_pivot,
    input  cplx_t                    i_element,
    input  logic        [ TAG_W-1:0] i_tag,
    output logic signed [MANT_W-1:0] o_magnitude,
    output logic        [ TAG_W-1:0] o_magnitude_tag,
    output logic signed [COEF_W-1:0] o_c,
    output coef_t                    o_s,
    output logic signed [  COEF_W:0] o_s_diff,
    output logic signed [  COEF_W:0] o_s_sum,
    output logic        [ TAG_W-1:0] o_tag
);

  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;

  localparam logic signed [COEF_W-1:0] ONE = COEF_W'(1) <<< COEF_FRAC;

  // abs and zero detection
  mant_t pivot_abs;
  logic  pivot_negative;
  logic  element_zero;

  assign pivot_negative = i_pivot < 0;
  assign pivot_abs = pivot_negative ? saturate_negate(i_pivot) : i_pivot;
  assign element_zero = (i_element.re == '0) && (i_element.im == '0);

  // cordic 1, vectoring on the element
  localparam int SIDE1_W = MANT_W + 2 + TAG_W;

  mant_t element_abs;
  angle_t element_phase;
  logic [SIDE1_W-1:0] side1_out;
  mant_t pivot_abs1;
  logic negative1;
  logic zero1;
  logic [TAG_W-1:0] tag1;
  logic signed [MANT_W-1:0] unused_y1;

  bnc_cordic #(
      .VECTORING (1'b1),
      .PREROTATE (1'b1),
      .COMPENSATE(1'b1),
      .IO_W      (MANT_W),
      .IN_FRAC   (MANT_FRAC),
      .OUT_FRAC  (MANT_FRAC),
      .SIDE_W    (SIDE1_W)
  ) u_cordic1 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_x      (i_element.re),
      .i_y      (i_element.im),
      .i_z      ('0),
      .i_side   ({pivot_abs, pivot_negative, element_zero, i_tag}),
      .o_x      (element_abs),
      .o_y      (unused_y1),
      .o_z      (element_phase),
      .o_side   (side1_out)
  );

  assign {pivot_abs1, negative1, zero1, tag1} = side1_out;

  // cordic 2, vectoring on the two magnitudes
  localparam int SIDE2_W = ANGLE_W + MANT_W + 2 + TAG_W;

  mant_t radius;
  angle_t theta;
  logic [SIDE2_W-1:0] side2_out;
  angle_t phase2;
  mant_t pivot_abs2;
  logic negative2;
  logic zero2;
  logic [TAG_W-1:0] tag2;
  logic signed [MANT_W-1:0] unused_y2;

  bnc_cordic #(
      .VECTORING (1'b1),
      .PREROTATE (1'b0),
      .COMPENSATE(1'b1),
      .IO_W      (MANT_W),
      .IN_FRAC   (MANT_FRAC),
      .OUT_FRAC  (MANT_FRAC),
      .SIDE_W    (SIDE2_W)
  ) u_cordic2 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_x      (pivot_abs1),
      .i_y      (element_abs),
      .i_z      ('0),
      .i_side   ({zero1 ? angle_t'(0) : element_phase, pivot_abs1, negative1, zero1, tag1}),
      .o_x      (radius),
      .o_y      (unused_y2),
      .o_z      (theta),
      .o_side   (side2_out)
  );

  assign {phase2, pivot_abs2, negative2, zero2, tag2} = side2_out;

  // new pivot, exact when there is nothing to eliminate
  mant_t magnitude_r;
  logic [TAG_W-1:0] magnitude_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      magnitude_r <= zero2 ? pivot_abs2 : radius;
      magnitude_tag_r <= tag2;
    end
  end

  assign o_magnitude = magnitude_r;
  assign o_magnitude_tag = magnitude_tag_r;

  // cordic 3, cos and sin of theta
  localparam int SIDE3_W = ANGLE_W + 2 + TAG_W;

  logic signed [COEF_W-1:0] cosine;
  logic signed [COEF_W-1:0] sine;
  logic [SIDE3_W-1:0] side3_out;
  angle_t phase3;
  logic negative3;
  logic zero3;
  logic [TAG_W-1:0] tag3;
  angle_t unused_z3;

  bnc_cordic #(
      .VECTORING (1'b0),
      .PREROTATE (1'b0),
      .COMPENSATE(1'b0),
      .IO_W      (COEF_W),
      .IN_FRAC   (COEF_FRAC),
      .OUT_FRAC  (COEF_FRAC),
      .SIDE_W    (SIDE3_W)
  ) u_cordic3 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_x      (CORDIC_KINV_COEF),
      .i_y      ('0),
      .i_z      (theta),
      .i_side   ({phase2, negative2, zero2, tag2}),
      .o_x      (cosine),
      .o_y      (sine),
      .o_z      (unused_z3),
      .o_side   (side3_out)
  );

  assign {phase3, negative3, zero3, tag3} = side3_out;

  // cordic 4, s = sin(theta) exp(-j phi)
  localparam int SIDE4_W = COEF_W + 2 + TAG_W;

  coef_t s_rotated;
  logic [SIDE4_W-1:0] side4_out;
  logic signed [COEF_W-1:0] cosine4;
  logic negative4;
  logic zero4;
  logic [TAG_W-1:0] tag4;
  angle_t unused_z4;

  bnc_cordic #(
      .VECTORING (1'b0),
      .PREROTATE (1'b1),
      .COMPENSATE(1'b1),
      .IO_W      (COEF_W),
      .IN_FRAC   (COEF_FRAC),
      .OUT_FRAC  (COEF_FRAC),
      .SIDE_W    (SIDE4_W)
  ) u_cordic4 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_x      (sine),
      .i_y      ('0),
      .i_z      (-phase3),
      .i_side   ({cosine, negative3, zero3, tag3}),
      .o_x      (s_rotated.re),
      .o_y      (s_rotated.im),
      .o_z      (unused_z4),
      .o_side   (side4_out)
  );

  assign {cosine4, negative4, zero4, tag4} = side4_out;

  // sign select and the identity rotation, with the sums of s for the row multipliers
  logic signed [COEF_W-1:0] c_r;
  coef_t s_r;
  logic signed [COEF_W:0] s_diff_r;
  logic signed [COEF_W:0] s_sum_r;
  logic [TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      if (zero4) begin
        c_r <= negative4 ? -ONE : ONE;
        s_r <= '0;
        s_diff_r <= '0;
        s_sum_r <= '0;
      end else begin
        c_r <= negative4 ? -cosine4 : cosine4;
        s_r <= s_rotated;
        s_diff_r <= (COEF_W + 1)'(s_rotated.im) - (COEF_W + 1)'(s_rotated.re);
        s_sum_r <= (COEF_W + 1)'(s_rotated.re) + (COEF_W + 1)'(s_rotated.im);
      end
      tag_r <= tag4;
    end
  end

  assign o_c      = c_r;
  assign o_s      = s_r;
  assign o_s_diff = s_diff_r;
  assign o_s_sum  = s_sum_r;
  assign o_tag    = tag_r;

endmodule
