module bnc_ldpc_packer
  import bnc_pkg::*;
  import bnc_ldpc_pkg::*;
#(
    parameter int LANE_W     = 1,
    parameter int BEAT_LANES = 128
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_clear,
    input  logic                              i_valid,
    output logic                              o_ready,
    input  logic [     LANES-1:0][LANE_W-1:0] i_data,
    input  logic [    LIFT_W-1:0]             i_count,
    input  logic                              i_flush,
    output logic                              o_valid,
    input  logic                              i_ready,
    output logic [BEAT_LANES-1:0][LANE_W-1:0] o_data
);

  localparam int HOLD_LANES = BEAT_LANES + LANES;
  localparam int FILL_W = $clog2(HOLD_LANES + 1);
  localparam int OFFSET_W = $clog2(BEAT_LANES);

  typedef logic [HOLD_LANES*LANE_W-1:0] hold_t;

  hold_t hold_r;
  logic [FILL_W-1:0] fill_r;
  logic [LANES-1:0][LANE_W-1:0] masked;
  logic [LANES-1:0] mask;
  logic accept;
  logic emit;

  assign mask = lane_mask(i_count);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      masked[lane] = mask[lane] ? i_data[lane] : '0;
    end
  end

  assign o_ready = i_rst_n && fill_r < FILL_W'(BEAT_LANES);
  assign o_valid = i_rst_n && (fill_r >= FILL_W'(BEAT_LANES) || (i_flush && fill_r != '0));
  assign accept = i_valid && o_ready;
  assign emit = o_valid && i_ready;
  assign o_data = hold_r[BEAT_LANES*LANE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fill_r <= '0;
    end else if (accept) begin
      fill_r <= fill_r + FILL_W'(i_count);
    end else if (emit) begin
      fill_r <= fill_r > FILL_W'(BEAT_LANES) ? fill_r - FILL_W'(BEAT_LANES) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      hold_r <= '0;
    end else if (accept) begin
      hold_r <= hold_r | (hold_t'(masked) << (LANE_W * int'(fill_r[OFFSET_W-1:0])));
    end else if (emit) begin
      hold_r <= hold_r >> (BEAT_LANES * LANE_W);
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && emit));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_count != '0 && i_count <= LIFT_W'(LANES));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_clear |=> o_valid && $stable(
      o_data
  ));

endmodule
