module bnc_chest_horner
  import bnc_front_pkg::*;
#(
    parameter int TAG_W = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic  [     TAG_W-1:0] i_tag,
    input  coef_t                  i_a,
    input  logic  [FRACTION_W-1:0] i_t,
    input  coef_t                  i_b,
    output logic                   o_valid,
    output logic  [     TAG_W-1:0] o_tag,
    output logic  [FRACTION_W-1:0] o_t,
    output coef_t                  o_a
);

  // three partial products of a t, so no multiplier is wider than 16 x 21
  localparam int PART_W = 16;
  localparam int PRODUCT_W = COEF_W + FRACTION_W + 1;
  localparam int PARTIAL_W = PART_W + FRACTION_W + 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;

  logic [2:0] valid_r;
  logic [2:0][TAG_W-1:0] tag_r;
  logic [2:0][FRACTION_W-1:0] t_r;
  coef_t [1:0] b_r;
  partial_t high_r;
  partial_t middle_r;
  partial_t low_r;
  product_t sum_r;
  coef_t a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[1:0], i_tag};
    t_r   <= {t_r[1:0], i_t};
    b_r   <= {b_r[0], i_b};
  end

  // partial products
  always_ff @(posedge i_clk) begin
    high_r <= partial_t'($signed(i_a[COEF_W-1:2*PART_W])) * partial_t'($signed({1'b0, i_t}));
    middle_r <= partial_t'($signed(
        {1'b0, i_a[2*PART_W-1:PART_W]}
    )) * partial_t'($signed(
        {1'b0, i_t}
    ));
    low_r <= partial_t'($signed({1'b0, i_a[PART_W-1:0]})) * partial_t'($signed({1'b0, i_t}));
  end

  // a t + 2^19, then b + (a t + 2^19) >> 20
  always_ff @(posedge i_clk) begin
    sum_r <= (product_t'(high_r) <<< (2 * PART_W)) + (product_t'(middle_r) <<< PART_W) + product_t'(low_r) +
        (product_t'(1) <<< (BRIDGE_FRAC - 1));
    a_r <= b_r[1] + coef_t'(sum_r >>> BRIDGE_FRAC);
  end

  assign o_valid = valid_r[2];
  assign o_tag = tag_r[2];
  assign o_t = t_r[2];
  assign o_a = a_r;

endmodule
