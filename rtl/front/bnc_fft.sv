module bnc_fft
  import bnc_front_pkg::*;
#(
    parameter int LOG2_MAX = 11,
    parameter int SKIP = 0,
    parameter int IN_W = 20,
    parameter logic [LOG2_MAX-1:0] GROW = '0,
    parameter logic [LOG2_MAX-1:0] SCALE = '1,
    parameter int LANES = 1,
    localparam int OUT_W = IN_W + count_ones(32'(GROW))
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

  localparam int LATENCY = fft_latency(LOG2_MAX, SKIP);

  function automatic int width_before(input int stage);
    int width;
    width = IN_W;
    for (int i = SKIP; i < stage; i++) begin
      width += int'(GROW[i]);
    end
    return width;
  endfunction

  // stages below SKIP are left out, so the transform is 2^(LOG2_MAX-SKIP) points at most
  for (genvar stage = SKIP; stage < LOG2_MAX; stage++) begin : g_stage
    localparam int DELAY = stage_delay(LOG2_MAX, stage);
    localparam int DELAY_BIT = $clog2(DELAY);
    localparam int W_IN = width_before(stage);
    localparam int W_OUT = width_before(stage + 1);
    localparam int MODE = GROW[stage] ? 1 : (SCALE[stage] ? 0 : 2);

    logic in_valid;
    logic in_first;
    logic [LANES-1:0][W_IN-1:0] in_re;
    logic [LANES-1:0][W_IN-1:0] in_im;
    logic bf_valid;
    logic bf_first;
    logic [LANES-1:0][W_OUT-1:0] bf_re;
    logic [LANES-1:0][W_OUT-1:0] bf_im;
    logic out_valid;
    logic out_first;
    logic [LANES-1:0][W_OUT-1:0] out_re;
    logic [LANES-1:0][W_OUT-1:0] out_im;

    if (stage == SKIP) begin : g_input
      // a block start is taken only with a valid sample, because the delay lines carry it as a tag
      assign in_valid = i_valid;
      assign in_first = i_valid && i_first;
      assign in_re = i_re;
      assign in_im = i_im;
    end else begin : g_chain
      assign in_valid = g_stage[stage-1].out_valid;
      assign in_first = g_stage[stage-1].out_first;
      assign in_re = g_stage[stage-1].out_re;
      assign in_im = g_stage[stage-1].out_im;
    end

    bnc_fft_stage #(
        .DELAY (DELAY),
        .IN_W  (W_IN),
        .MODE  (MODE),
        .ROTATE(stage_rotates(LOG2_MAX, stage)),
        .LANES (LANES)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid),
        .i_first(in_first),
        .i_re   (in_re),
        .i_im   (in_im),
        .o_valid(bf_valid),
        .o_first(bf_first),
        .o_re   (bf_re),
        .o_im   (bf_im)
    );

    if (stage_twiddles(LOG2_MAX, stage)) begin : g_twiddle
      // exponent from the position: lone stage (p mod d) b, pair (p mod d)(b1 + 2 b2)
      localparam int BLOCK_BITS = (stage == 0) ? DELAY_BIT + 1 : DELAY_BIT + 2;

      logic [DELAY_BIT+1:0] position_r;
      logic [DELAY_BIT+1:0] position;
      logic [DELAY_BIT-1:0] offset;
      logic [1:0] factor;
      logic [BLOCK_BITS-1:0] exponent;
      logic angle_valid_r;
      logic angle_first_r;
      logic [LANES-1:0][W_OUT-1:0] angle_re_r;
      logic [LANES-1:0][W_OUT-1:0] angle_im_r;
      logic [LANES-1:0][BLOCK_BITS-1:0] alpha_r;

      assign position = bf_first ? '0 : position_r + 1'b1;
      assign offset   = position[DELAY_BIT-1:0];

      always_comb begin
        if (stage == 0) begin
          factor = {1'b0, position[DELAY_BIT]};
        end else begin
          factor = {position[DELAY_BIT], position[DELAY_BIT+1]};
        end
        exponent = BLOCK_BITS'(offset) * BLOCK_BITS'(factor);
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          position_r <= '0;
          angle_valid_r <= 1'b0;
          angle_first_r <= 1'b0;
        end else begin
          if (bf_valid) begin
            position_r <= position;
          end
          angle_valid_r <= bf_valid;
          angle_first_r <= bf_first;
        end
      end

      // the stage resolves 2^BLOCK_BITS angles, so its table holds only those
      always_ff @(posedge i_clk) begin
        angle_re_r <= bf_re;
        angle_im_r <= bf_im;
        alpha_r <= {LANES{exponent}};
      end

      bnc_fft_twiddle #(
          .WIDTH     (W_OUT),
          .OUT_W     (W_OUT),
          .SHIFT     (TWIDDLE_FRAC),
          .TAG_W     (2),
          .ANGLE_BITS(BLOCK_BITS),
          .LANES     (LANES)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_tag  ({angle_valid_r, angle_first_r}),
          .i_re   (angle_re_r),
          .i_im   (angle_im_r),
          .i_alpha(alpha_r),
          .o_tag  ({out_valid, out_first}),
          .o_re   (out_re),
          .o_im   (out_im)
      );
    end else begin : g_direct
      assign out_valid = bf_valid;
      assign out_first = bf_first;
      assign out_re = bf_re;
      assign out_im = bf_im;
    end

  end

  assign o_valid = g_stage[LOG2_MAX-1].out_valid;
  assign o_first = g_stage[LOG2_MAX-1].out_first;
  assign o_re = g_stage[LOG2_MAX-1].out_re;
  assign o_im = g_stage[LOG2_MAX-1].out_im;

  // assertions
  if (LOG2_MAX % 2 == 0) begin : g_size_check
    $error("bnc_fft is built for an odd number of stages");
  end

  if (SKIP < 0 || SKIP >= LOG2_MAX || (SKIP != 0 && SKIP % 2 == 0)) begin : g_skip_check
    $error("bnc_fft leaves out stage 0 alone or with whole stage pairs");
  end

  if ((32'(GROW) & ((32'd1 << SKIP) - 32'd1)) != 32'd0) begin : g_grow_check
    $error("bnc_fft grows only in the stages it builds");
  end

  localparam int FLIGHT_W = $clog2(LATENCY + 2);

  logic [FLIGHT_W-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + FLIGHT_W'(i_valid) - FLIGHT_W'(o_valid);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= FLIGHT_W'(LATENCY));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> in_flight_r != '0);

  // a block enters on consecutive cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> $past(i_valid));

endmodule
