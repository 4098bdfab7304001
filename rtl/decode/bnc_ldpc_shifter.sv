module bnc_ldpc_shifter
  import bnc_pkg::*;
  import bnc_ldpc_pkg::*;
#(
    parameter int LANE_W = APP_W
) (
    input  logic                           i_clk,
    input  logic [  LANES-1:0][LANE_W-1:0] i_data,
    input  logic [SHIFT_W-1:0]             i_shift,
    input  logic [ LIFT_W-1:0]             i_lift,
    output logic [  LANES-1:0][LANE_W-1:0] o_data
);

  // lane i of the output takes lane (i + shift) mod lift of the input, and
  // lanes at and above lift are zero
  localparam int FINE_W = 4;
  localparam int FINE_LANES = 1 << FINE_W;

  typedef logic [LANES*LANE_W-1:0] flat_t;

  logic [LIFT_W-1:0] wrap;
  flat_t down_fine;
  flat_t up_fine;
  flat_t down_r;
  flat_t up_r;
  logic [SHIFT_W-FINE_W-1:0] down_coarse_r;
  logic [LIFT_W-FINE_W-1:0] up_coarse_r;
  logic [LANES-1:0] take_down;
  logic [LANES-1:0] take_any;
  logic [LANES-1:0] take_down_r;
  logic [LANES-1:0] take_any_r;
  flat_t down;
  flat_t up;

  // stage 1, shift by the low bits of both amounts
  assign wrap = i_lift - LIFT_W'(i_shift);
  assign down_fine = flat_t'(i_data) >> (LANE_W * int'(i_shift[FINE_W-1:0]));
  assign up_fine = flat_t'(i_data) << (LANE_W * int'(wrap[FINE_W-1:0]));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      take_down[lane] = lane < int'(wrap);
      take_any[lane]  = lane < int'(i_lift);
    end
  end

  always_ff @(posedge i_clk) begin
    down_r <= down_fine;
    up_r <= up_fine;
    down_coarse_r <= i_shift[SHIFT_W-1:FINE_W];
    up_coarse_r <= wrap[LIFT_W-1:FINE_W];
    take_down_r <= take_down;
    take_any_r <= take_any;
  end

  // stage 2, coarse shifts and lane select
  assign down = down_r >> (LANE_W * FINE_LANES * int'(down_coarse_r));
  assign up   = up_r << (LANE_W * FINE_LANES * int'(up_coarse_r));

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!take_any_r[lane]) begin
        o_data[lane] <= '0;
      end else if (take_down_r[lane]) begin
        o_data[lane] <= down[lane*LANE_W+:LANE_W];
      end else begin
        o_data[lane] <= up[lane*LANE_W+:LANE_W];
      end
    end
  end

  // assertions
  logic [LANES-1:0] live_r;
  logic outside_zero;

  always_ff @(posedge i_clk) begin
    live_r <= take_any_r;
  end

  always_comb begin
    outside_zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!live_r[lane] && o_data[lane] != '0) begin
        outside_zero = 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) outside_zero);

endmodule
