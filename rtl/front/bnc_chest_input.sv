module bnc_chest_input
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_pilot_valid,
    input  logic       [ANT_W-1:0] i_pilot_antenna,
    input  sc_t                    i_pilot_sc,
    input  iq_t                    i_pilot_data,
    input  frame_cfg_t             i_pilot_cfg,
    output logic                   o_tag_valid,
    output pilot_tag_t             o_tag,
    output logic                   o_fft_valid,
    output logic                   o_fft_first,
    output tap_t                   o_fft_re,
    output tap_t                   o_fft_im
);

  pilot_tag_t tag_r;
  logic setup;
  logic delayed_valid;
  logic delayed_first;
  iq_t delayed_data;
  logic zc_ready;
  logic [ANGLE_W-1:0] alpha;
  logic aligned_valid_r;
  logic aligned_first_r;
  iq_t aligned_data_r;
  logic despread_valid;
  logic despread_first;
  tap_t despread_re;
  tap_t despread_im;

  logic active_r;
  logic [10:0] position_r;
  tap_t hold_re_r;
  tap_t hold_im_r;
  logic fft_valid_r;
  logic fft_first_r;
  tap_t fft_re_r;
  tap_t fft_im_r;
  logic [11:0] points;
  logic [10:0] half_sc;
  logic [10:0] position;
  logic starting;

  // pilot of one antenna: configuration at k = 0, samples delayed while 4096 u / Nzc is formed
  assign setup = i_pilot_valid && i_pilot_sc == '0;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      tag_r.cfg <= i_pilot_cfg;
      tag_r.antenna <= i_pilot_antenna;
    end
  end

  bnc_fft_delay #(
      .DEPTH(PILOT_DELAY),
      .WIDTH(32),
      .TAG_W(2)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({i_pilot_valid, setup}),
      .i_data (i_pilot_data),
      .o_tag  ({delayed_valid, delayed_first}),
      .o_data (delayed_data)
  );

  bnc_chest_zc u_zc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_setup (setup),
      .i_length(i_pilot_cfg.zc_length),
      .i_root  (i_pilot_cfg.zc_root),
      .o_ready (zc_ready),
      .i_valid (delayed_valid),
      .i_first (delayed_first),
      .o_alpha (alpha)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aligned_valid_r <= 1'b0;
      aligned_first_r <= 1'b0;
    end else begin
      aligned_valid_r <= delayed_valid;
      aligned_first_r <= delayed_first;
    end
  end

  always_ff @(posedge i_clk) begin
    aligned_data_r <= delayed_data;
  end

  // despread, Y conj(z) is Y times the twiddle of angle -alpha
  bnc_fft_twiddle #(
      .WIDTH(SAMPLE_W),
      .OUT_W(TAP_W),
      .SHIFT(TWIDDLE_FRAC - DESPREAD_FRAC),
      .TAG_W(2)
  ) u_despread (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({aligned_valid_r, aligned_first_r}),
      .i_re   (aligned_data_r.re),
      .i_im   (aligned_data_r.im),
      .i_alpha(-alpha),
      .o_tag  ({despread_valid, despread_first}),
      .o_re   (despread_re),
      .o_im   (despread_im)
  );

  // inverse transform input: negative half, a zero for DC, positive half, zeros
  assign points   = fft_points(tag_r.cfg.fft_size);
  assign half_sc  = 11'(tag_r.cfg.num_sc[SC_W-1:1]);
  assign starting = despread_valid && despread_first;
  assign position = starting ? '0 : position_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      position_r <= '0;
      fft_valid_r <= 1'b0;
      fft_first_r <= 1'b0;
    end else begin
      fft_valid_r <= starting || active_r;
      fft_first_r <= starting;
      if (starting || active_r) begin
        position_r <= position;
        active_r   <= 12'(position) != points - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (position == half_sc) begin
      hold_re_r <= despread_re;
      hold_im_r <= despread_im;
    end else if (position > half_sc) begin
      hold_re_r <= despread_re;
      hold_im_r <= despread_im;
    end
    // re and im swapped, so the forward transform computes the inverse
    if (position < half_sc) begin
      fft_re_r <= despread_im;
      fft_im_r <= despread_re;
    end else if (position > half_sc && 12'(position) <= {half_sc, 1'b0}) begin
      fft_re_r <= hold_im_r;
      fft_im_r <= hold_re_r;
    end else begin
      fft_re_r <= '0;
      fft_im_r <= '0;
    end
  end

  assign o_tag_valid = starting;
  assign o_tag = tag_r;
  assign o_fft_valid = fft_valid_r;
  assign o_fft_first = fft_first_r;
  assign o_fft_re = fft_re_r;
  assign o_fft_im = fft_im_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delayed_valid |-> zc_ready);

  // an antenna's pilot arrives on consecutive cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pilot_valid && i_pilot_sc != '0 |-> $past(
      i_pilot_valid
  ) && $past(
      i_pilot_sc
  ) == i_pilot_sc - 1'b1);

  // the next antenna starts after the inverse transform has taken the previous one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starting |-> !active_r);

endmodule
