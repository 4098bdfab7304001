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
    output logic                   o_valid,
    output logic                   o_first,
    output sc_t                    o_sc,
    output logic       [ANT_W-1:0] o_antenna,
    output frame_cfg_t             o_cfg,
    output tap_t                   o_re,
    output tap_t                   o_im
);

  logic setup;
  frame_cfg_t cfg_r;
  logic [ANT_W-1:0] antenna_r;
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
  sc_t sc_r;
  frame_cfg_t out_cfg_r;
  logic [ANT_W-1:0] out_antenna_r;

  // configuration at k = 0, samples delayed while 4096 u / Nzc is formed
  assign setup = i_pilot_valid && i_pilot_sc == '0;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      cfg_r <= i_pilot_cfg;
      antenna_r <= i_pilot_antenna;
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

  // subcarrier index and antenna travel with the despread values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_r <= '0;
    end else if (despread_valid) begin
      sc_r <= despread_first ? SC_W'(1) : sc_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (despread_valid && despread_first) begin
      out_cfg_r <= cfg_r;
      out_antenna_r <= antenna_r;
    end
  end

  assign o_valid = despread_valid;
  assign o_first = despread_first;
  assign o_sc = despread_first ? '0 : sc_r;
  assign o_antenna = despread_first ? antenna_r : out_antenna_r;
  assign o_cfg = despread_first ? cfg_r : out_cfg_r;
  assign o_re = despread_re;
  assign o_im = despread_im;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delayed_valid |-> zc_ready);

  // an antenna's pilot arrives on consecutive cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pilot_valid && i_pilot_sc != '0 |-> $past(
      i_pilot_valid
  ) && $past(
      i_pilot_sc
  ) == i_pilot_sc - 1'b1);

endmodule
