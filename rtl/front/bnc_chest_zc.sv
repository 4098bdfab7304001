module bnc_chest_zc
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_setup,
    input  sc_t                i_length,
    input  sc_t                i_root,
    output logic               o_ready,
    input  logic               i_valid,
    input  logic               i_first,
    output logic [ANGLE_W-1:0] o_alpha
);

  localparam int DIVIDE_STEPS = ANGLE_W;

  // 4096 x value = quotient x length + remainder, remainder < length
  typedef struct packed {
    logic [ANGLE_W-1:0] quotient;
    sc_t remainder;
  } scaled_t;

  typedef struct packed {
    sc_t m;
    scaled_t phase;
    scaled_t step;
  } state_t;

  sc_t length_r;
  scaled_t root_r;
  logic [3:0] divide_count_r;
  logic dividing_r;
  state_t state_r;
  state_t start;
  state_t current;
  state_t next;
  logic [ANGLE_W-1:0] alpha_r;
  logic [SC_W:0] doubled;

  function automatic scaled_t add_scaled(input scaled_t a, input scaled_t b, input sc_t length);
    logic [SC_W:0] remainder;
    scaled_t result;
    remainder = {1'b0, a.remainder} + {1'b0, b.remainder};
    result.quotient = a.quotient + b.quotient;
    if (remainder >= {1'b0, length}) begin
      remainder = remainder - {1'b0, length};
      result.quotient = result.quotient + 1'b1;
    end
    result.remainder = sc_t'(remainder);
    return result;
  endfunction

  // 4096 u / Nzc by restoring division, one quotient bit a cycle
  assign doubled = {root_r.remainder, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dividing_r <= 1'b0;
      divide_count_r <= '0;
    end else if (i_setup) begin
      dividing_r <= 1'b1;
      divide_count_r <= '0;
    end else if (dividing_r) begin
      divide_count_r <= divide_count_r + 1'b1;
      if (divide_count_r == 4'(DIVIDE_STEPS - 1)) begin
        dividing_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      length_r <= i_length;
      root_r.quotient <= '0;
      root_r.remainder <= i_root;
    end else if (dividing_r) begin
      if (doubled >= {1'b0, length_r}) begin
        root_r.remainder <= sc_t'(doubled - {1'b0, length_r});
        root_r.quotient  <= {root_r.quotient[ANGLE_W-2:0], 1'b1};
      end else begin
        root_r.remainder <= sc_t'(doubled);
        root_r.quotient  <= {root_r.quotient[ANGLE_W-2:0], 1'b0};
      end
    end
  end

  assign o_ready = !dividing_r && !i_setup;

  // phase index u m (m + 1) / 2 and its step u (m + 1), both scaled by 4096 / Nzc;
  // the phase carries floor(Nzc / 2) so that its quotient is rounded
  always_comb begin
    start.m = '0;
    start.phase.quotient = '0;
    start.phase.remainder = length_r >> 1;
    start.step = root_r;
    current = i_first ? start : state_r;
    next = start;
    if (current.m != length_r - 1'b1) begin
      next.m = current.m + 1'b1;
      next.phase = add_scaled(current.phase, current.step, length_r);
      next.step = add_scaled(current.step, root_r, length_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (i_valid) begin
      state_r <= next;
    end
  end

  always_ff @(posedge i_clk) begin
    alpha_r <= current.phase.quotient;
  end

  assign o_alpha = alpha_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      current.phase.remainder < length_r && current.step.remainder < length_r);

endmodule
