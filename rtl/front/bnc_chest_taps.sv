module bnc_chest_taps
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_fft_valid,
    input  logic                           i_fft_first,
    input  tap_t                           i_fft_re,
    input  tap_t                           i_fft_im,
    input  logic                           i_tag_valid,
    input  pilot_tag_t                     i_tag,
    output logic                           o_tag_pop,
    output logic                           o_window_write,
    output logic                           o_window_bank,
    output logic       [      LAYER_W-1:0] o_window_layer,
    output logic       [WINDOW_ADDR_W-1:0] o_window_addr,
    output tap_iq_t                        o_window_data,
    output logic                           o_ready,
    output logic                           o_ready_bank,
    output pilot_tag_t                     o_ready_tag,
    output logic                           o_done,
    output pilot_tag_t                     o_done_tag,
    output logic       [      NOISE_W-1:0] o_done_noise
);

  localparam int ENERGY_W = 2 * TAP_W;

  typedef logic signed [ENERGY_W-1:0] energy_t;

  pilot_tag_t tag_r;
  logic [10:0] position_r;
  logic [10:0] position;
  logic bank_r;

  logic s1_valid_r;
  logic s1_end_r;
  logic [10:0] s1_tap_r;
  tap_iq_t s1_data_r;

  logic s2_valid_r;
  logic s2_end_r;
  logic s2_window_r;
  logic s2_noise_r;
  logic [LAYER_W-1:0] s2_layer_r;
  logic [WINDOW_ADDR_W-1:0] s2_offset_r;
  tap_iq_t s2_data_r;

  logic s3_noise_r;
  logic s3_end_r;
  logic [ENERGY_W-1:0] s3_re_energy_r;
  logic [ENERGY_W-1:0] s3_im_energy_r;
  logic [NOISE_W-1:0] noise_r;
  logic done_r;
  logic [NOISE_W-1:0] done_noise_r;
  pilot_tag_t done_tag_r;
  pilot_tag_t end_tag_r;

  logic [3:0] log2_points;
  logic [11:0] points;
  logic [9:0] lead;
  logic [10:0] relative;
  logic [1:0] layer;
  logic [10:0] offset;
  logic [10:0] quarter_mask;
  logic window;
  logic [10:0] noise_limit;

  // tap index of each output position
  assign o_tag_pop = i_fft_valid && i_fft_first;
  assign position = i_fft_first ? '0 : position_r + 1'b1;
  assign log2_points = 4'(9 + int'(tag_r.cfg.fft_size));
  assign points = fft_points(tag_r.cfg.fft_size);

  always_ff @(posedge i_clk) begin
    if (o_tag_pop) begin
      tag_r <= i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      s1_valid_r <= 1'b0;
      s1_end_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_fft_valid;
      s1_end_r <= i_fft_valid && 12'(position) == fft_points(
          o_tag_pop ? i_tag.cfg.fft_size : tag_r.cfg.fft_size
      ) - 1'b1;
      if (i_fft_valid) begin
        position_r <= position;
      end
    end
  end

  // taps come back with re and im swapped
  always_ff @(posedge i_clk) begin
    s1_tap_r <= position;
    s1_data_r.re <= i_fft_im;
    s1_data_r.im <= i_fft_re;
  end

  // window of layer l: r = (n + lead) mod N, floor(r / (N/4)) = l, r mod (N/4) < W
  assign lead = window_lead(tag_r.cfg.tap_window);
  assign relative = (bit_reverse(s1_tap_r, int'(log2_points)) + 11'(lead)) & 11'(points - 1'b1);
  assign layer = 2'(relative >> (log2_points - 4'd2));
  assign quarter_mask = 11'(points[11:2] - 1'b1);
  assign offset = relative & quarter_mask;
  assign window = {1'b0, layer} < tag_r.cfg.num_layers && offset < 11'(tag_r.cfg.tap_window);

  // Noise taps are the first half of each gap after a window position, in
  // unused quarters too. The second half holds the leading edge of the next
  // response, and the start of an unused quarter holds aliases of the used
  // layers that the guard fill leaves, so neither counts as noise.
  assign noise_limit = (11'(points[11:2]) + 11'(tag_r.cfg.tap_window)) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_end_r   <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_end_r   <= s1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_window_r <= window;
    s2_noise_r  <= offset >= 11'(tag_r.cfg.tap_window) && offset < noise_limit;
    s2_layer_r  <= layer;
    s2_offset_r <= WINDOW_ADDR_W'(offset);
    s2_data_r   <= s1_data_r;
  end

  assign o_window_write = s2_valid_r && s2_window_r;
  assign o_window_bank  = bank_r;
  assign o_window_layer = s2_layer_r;
  assign o_window_addr  = s2_offset_r;
  assign o_window_data  = s2_data_r;

  // noise energy of the taps outside every window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_noise_r <= 1'b0;
      s3_end_r <= 1'b0;
      noise_r <= '0;
      bank_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      s3_noise_r <= s2_valid_r && s2_noise_r;
      s3_end_r <= s2_end_r;
      done_r <= s3_end_r;
      if (s3_end_r) begin
        noise_r <= '0;
      end else if (s3_noise_r) begin
        noise_r <= noise_r + NOISE_W'(s3_re_energy_r) + NOISE_W'(s3_im_energy_r);
      end
      if (s2_end_r) begin
        bank_r <= !bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s3_re_energy_r <= ENERGY_W'(energy_t'(s2_data_r.re) * energy_t'(s2_data_r.re));
    s3_im_energy_r <= ENERGY_W'(energy_t'(s2_data_r.im) * energy_t'(s2_data_r.im));
    if (s1_end_r) begin
      end_tag_r <= tag_r;
    end
    if (s3_end_r) begin
      done_noise_r <= noise_r + (s3_noise_r ? NOISE_W'(s3_re_energy_r) + NOISE_W'(s3_im_energy_r) : '0);
      done_tag_r <= end_tag_r;
    end
  end

  // The windows are complete one cycle after the last write, and the
  // replicator must read from that cycle on: the next block but one writes
  // this bank again exactly N cycles later.
  assign o_ready = s3_end_r;
  assign o_ready_bank = !bank_r;
  assign o_ready_tag = end_tag_r;
  assign o_done = done_r;
  assign o_done_tag = done_tag_r;
  assign o_done_noise = done_noise_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_pop |-> i_tag_valid);

endmodule
