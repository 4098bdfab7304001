module bnc_chest_taps
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_fft_valid,
    input  logic                             i_fft_first,
    input  tap_t                             i_fft_re,
    input  tap_t                             i_fft_im,
    input  chest_block_t                     i_tag,
    output logic                             o_tag_pop,
    output logic                             o_window_write,
    output logic         [      LAYER_W-1:0] o_window_layer,
    output logic         [WINDOW_ADDR_W-1:0] o_window_addr,
    output tap_iq_t                          o_window_data,
    output logic                             o_done,
    output chest_block_t                     o_done_tag,
    output logic         [     ENERGY_W-1:0] o_done_energy
);

  localparam int SQUARE_W = 2 * TAP_W;
  localparam int POSITION_W = BLOCK_LOG2_MAX;

  typedef logic signed [SQUARE_W-1:0] square_t;

  chest_block_t tag_r;
  chest_block_t tag;
  logic [POSITION_W-1:0] position_r;
  logic [POSITION_W-1:0] position;

  logic s1_valid_r;
  logic s1_end_r;
  logic [POSITION_W-1:0] s1_position_r;
  tap_iq_t s1_data_r;
  chest_block_t s1_tag_r;

  logic [POSITION_W-1:0] tap;
  logic [POSITION_W-1:0] relative;
  logic [1:0] layer;
  logic [QUARTER_W-1:0] offset;
  logic [POSITION_W-1:0] size_mask;
  logic [QUARTER_W-1:0] lead;

  logic s2_valid_r;
  logic s2_end_r;
  logic s2_window_r;
  logic s2_noise_r;
  logic [LAYER_W-1:0] s2_layer_r;
  logic [WINDOW_ADDR_W-1:0] s2_addr_r;
  tap_iq_t s2_data_r;
  chest_block_t s2_tag_r;

  logic s3_end_r;
  logic s3_noise_r;
  logic [SQUARE_W-1:0] s3_re_square_r;
  logic [SQUARE_W-1:0] s3_im_square_r;
  chest_block_t s3_tag_r;

  logic [BLOCK_ENERGY_W-1:0] energy_r;
  logic [BLOCK_ENERGY_W-1:0] energy_total;
  logic done_r;
  chest_block_t done_tag_r;
  logic [ENERGY_W-1:0] done_energy_r;

  // output position in the block
  assign o_tag_pop = i_fft_valid && i_fft_first;
  assign tag = o_tag_pop ? i_tag : tag_r;
  assign position = i_fft_first ? '0 : position_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (o_tag_pop) begin
      tag_r <= i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_fft_valid;
      if (i_fft_valid) begin
        position_r <= position;
      end
    end
  end

  // taps come back with re and im swapped
  always_ff @(posedge i_clk) begin
    s1_end_r <= i_fft_valid && 11'(position) == (11'd1 << tag.log2_size) - 1'b1;
    s1_position_r <= position;
    s1_data_r.re <= i_fft_im;
    s1_data_r.im <= i_fft_re;
    s1_tag_r <= tag;
  end

  // tap n = bitreverse(p), r = (n + lead) mod P, layer r / Q, offset r mod Q
  assign size_mask = POSITION_W'((11'd1 << s1_tag_r.log2_size) - 1'b1);
  assign lead = s1_tag_r.width >> 1;
  assign tap = POSITION_W'(bit_reverse(11'(s1_position_r), int'(s1_tag_r.log2_size)));
  assign relative = (tap + POSITION_W'(lead)) & size_mask;
  assign layer = 2'(relative >> (s1_tag_r.log2_size - LOG2_W'(2)));
  assign offset = QUARTER_W'(relative & (size_mask >> 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_end_r <= s1_valid_r && s1_end_r;
    s2_window_r <= {1'b0, layer} < s1_tag_r.num_layers && offset < s1_tag_r.width;
    s2_noise_r <= offset >= s1_tag_r.noise_low && offset < s1_tag_r.noise_high;
    s2_layer_r <= layer;
    s2_addr_r <= s1_tag_r.window_base + WINDOW_ADDR_W'(offset);
    s2_data_r <= s1_data_r;
    s2_tag_r <= s1_tag_r;
  end

  assign o_window_write = s2_valid_r && s2_window_r;
  assign o_window_layer = s2_layer_r;
  assign o_window_addr  = s2_addr_r;
  assign o_window_data  = s2_data_r;

  // noise energy of the block, times P^2
  always_ff @(posedge i_clk) begin
    s3_end_r <= s2_end_r;
    s3_noise_r <= s2_valid_r && s2_noise_r;
    s3_re_square_r <= SQUARE_W'(square_t'(s2_data_r.re) * square_t'(s2_data_r.re));
    s3_im_square_r <= SQUARE_W'(square_t'(s2_data_r.im) * square_t'(s2_data_r.im));
    s3_tag_r <= s2_tag_r;
  end

  assign energy_total = energy_r + (s3_noise_r ? BLOCK_ENERGY_W'(s3_re_square_r) +
      BLOCK_ENERGY_W'(s3_im_square_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r <= '0;
      done_r   <= 1'b0;
    end else begin
      done_r   <= s3_end_r;
      energy_r <= s3_end_r ? '0 : energy_total;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_end_r) begin
      done_tag_r <= s3_tag_r;
      done_energy_r <= ENERGY_W'(energy_total) << {s3_tag_r.log2_size, 1'b0};
    end
  end

  assign o_done = done_r;
  assign o_done_tag = done_tag_r;
  assign o_done_energy = done_energy_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_valid && !i_fft_first |-> $past(
      i_fft_valid
  ));

endmodule
