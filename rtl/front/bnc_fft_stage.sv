module bnc_fft_stage #(
    parameter  int DELAY  = 1024,
    parameter  int IN_W   = 20,
    parameter  int MODE   = 0,
    parameter  bit ROTATE = 1'b0,
    parameter  int LANES  = 1,
    localparam int OUT_W  = (MODE == 1) ? IN_W + 1 : IN_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_first,
    input  logic [LANES-1:0][ IN_W-1:0] i_re,
    input  logic [LANES-1:0][ IN_W-1:0] i_im,
    output logic                        o_valid,
    output logic                        o_first,
    output logic [LANES-1:0][OUT_W-1:0] o_re,
    output logic [LANES-1:0][OUT_W-1:0] o_im
);

  // butterfly modes
  localparam int MODE_SCALE = 0;
  localparam int MODE_GROW = 1;
  localparam int MODE_SATURATE = 2;

  localparam int DELAY_BIT = $clog2(DELAY);
  localparam int POSITION_W = DELAY_BIT + 2;
  localparam int SUM_W = IN_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [OUT_W-1:0] out_t;

  function automatic out_t finish(input sum_t value);
    sum_t result;
    result = value;
    if (MODE == MODE_GROW) begin
      return out_t'(value);
    end
    if (MODE == MODE_SCALE) begin
      // round to nearest, ties to even. The zero is written out because the synthesis front
      // end sign-extends a bit select of a signed argument inside a function.
      result = (value + sum_t'({1'b0, value[1]})) >>> 1;
    end
    if (MODE == MODE_SCALE || MODE == MODE_SATURATE) begin
      if (result > sum_t'(2 ** (OUT_W - 1) - 1)) begin
        return out_t'(2 ** (OUT_W - 1) - 1);
      end else if (result < -sum_t'(2 ** (OUT_W - 1))) begin
        return out_t'(-(2 ** (OUT_W - 1)));
      end
    end
    return out_t'(result);
  endfunction

  logic [POSITION_W-1:0] position_r;
  logic [POSITION_W-1:0] position;
  logic butterfly;
  logic rotate;
  logic held_valid;
  logic held_first;
  logic [LANES-1:0][1:0][OUT_W-1:0] held;
  logic [LANES-1:0][1:0][OUT_W-1:0] feed;
  logic out_valid_r;
  logic out_first_r;

  // position in the block
  assign position = i_first ? '0 : position_r + 1'b1;
  assign butterfly = i_valid && position[DELAY_BIT];
  assign rotate = ROTATE && position[DELAY_BIT+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
    end else if (i_valid) begin
      position_r <= position;
    end
  end

  // feedback delay line, one word for all lanes
  bnc_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(LANES * 2 * OUT_W),
      .TAG_W(2)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({i_valid, i_first}),
      .i_data (feed),
      .o_tag  ({held_valid, held_first}),
      .o_data (held)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
    end else begin
      out_valid_r <= held_valid;
      out_first_r <= held_first;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    out_t held_re;
    out_t held_im;
    sum_t in_re;
    sum_t in_im;
    sum_t a_re;
    sum_t a_im;
    sum_t b_re;
    sum_t b_im;
    out_t feed_re;
    out_t feed_im;
    out_t out_re_r;
    out_t out_im_r;

    assign held_re = held[lane][1];
    assign held_im = held[lane][0];

    // butterfly, -j on the input folded into the add and subtract
    assign in_re = sum_t'($signed(i_re[lane]));
    assign in_im = sum_t'($signed(i_im[lane]));
    assign a_re = sum_t'(held_re);
    assign a_im = sum_t'(held_im);
    assign b_re = rotate ? in_im : in_re;
    assign b_im = rotate ? -in_re : in_im;

    always_comb begin
      if (butterfly) begin
        feed_re = finish(a_re - b_re);
        feed_im = finish(a_im - b_im);
      end else begin
        feed_re = out_t'($signed(i_re[lane]));
        feed_im = out_t'($signed(i_im[lane]));
      end
    end

    assign feed[lane] = {feed_re, feed_im};

    always_ff @(posedge i_clk) begin
      if (butterfly) begin
        out_re_r <= finish(a_re + b_re);
        out_im_r <= finish(a_im + b_im);
      end else begin
        out_re_r <= held_re;
        out_im_r <= held_im;
      end
    end

    assign o_re[lane] = out_re_r;
    assign o_im[lane] = out_im_r;
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;

  // assertions
  if (DELAY != 2 ** DELAY_BIT) begin : g_delay_check
    $error("bnc_fft_stage needs a power-of-two DELAY");
  end

  // the first half of a block is stored raw, so the butterfly partner is valid
  assert property (@(posedge i_clk) disable iff (!i_rst_n) butterfly |-> held_valid);

  // block starts ride on valid samples only
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first |-> o_valid);

endmodule
