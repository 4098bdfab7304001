module bnc_remap_divide
  import bnc_remap_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic [DIVIDE_W-1:0] i_dividend,
    input  logic [DIVIDE_W-1:0] i_divisor,
    output logic                o_done,
    output logic [DIVIDE_W-1:0] o_quotient,
    output logic [DIVIDE_W-1:0] o_remainder
);

  localparam int STEP_W = $clog2(DIVIDE_W + 1);

  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic [DIVIDE_W-1:0] dividend_r;
  logic [DIVIDE_W-1:0] divisor_r;
  logic [DIVIDE_W-1:0] quotient_r;
  logic [DIVIDE_W-1:0] remainder_r;
  logic [DIVIDE_W:0] trial;

  // restoring division, one quotient bit per cycle from the top
  assign trial = {remainder_r, dividend_r[DIVIDE_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      step_r <= STEP_W'(DIVIDE_W);
    end else if (busy_r) begin
      step_r <= step_r - 1'b1;
      busy_r <= step_r != STEP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      dividend_r  <= i_dividend;
      divisor_r   <= i_divisor;
      remainder_r <= '0;
      quotient_r  <= '0;
    end else if (busy_r) begin
      dividend_r <= dividend_r << 1;
      if (trial >= {1'b0, divisor_r}) begin
        remainder_r <= DIVIDE_W'(trial - {1'b0, divisor_r});
        quotient_r  <= {quotient_r[DIVIDE_W-2:0], 1'b1};
      end else begin
        remainder_r <= DIVIDE_W'(trial);
        quotient_r  <= {quotient_r[DIVIDE_W-2:0], 1'b0};
      end
    end
  end

  assign o_done = !busy_r;
  assign o_quotient = quotient_r;
  assign o_remainder = remainder_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_divisor != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

endmodule
