module bnc_chest_layers
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_window_write,
    input  logic                           i_window_bank,
    input  logic       [      LAYER_W-1:0] i_window_layer,
    input  logic       [WINDOW_ADDR_W-1:0] i_window_addr,
    input  tap_iq_t                        i_window_data,
    input  logic                           i_start,
    input  logic                           i_start_bank,
    input  pilot_tag_t                     i_start_tag,
    output logic                           o_alloc,
    output sc_t                            o_alloc_size,
    input  ring_addr_t                     i_alloc_base,
    input  logic                           i_alloc_lost,
    output logic                           o_wr_valid,
    output ring_addr_t                     o_wr_entry,
    output logic       [        ANT_W-1:0] o_wr_antenna,
    output chan_t      [   NUM_LAYERS-1:0] o_wr_data,
    output logic                           o_done,
    output layer_tag_t                     o_done_tag
);

  localparam int READ_LATENCY = 2;
  localparam int RAMP_LATENCY = 3;
  localparam int TAG_DEPTH = 4;
  localparam int RAMP_SHIFT = TWIDDLE_FRAC + DESPREAD_FRAC;

  typedef logic signed [LAYER_DATA_W-1:0] layer_data_t;

  // replicator
  logic busy_r;
  logic bank_r;
  fft_size_e size_r;
  logic [9:0] tap_window_r;
  logic [2:0] num_layers_r;
  ring_addr_t base_r;
  logic lost_r;
  logic [1:0] block_r;
  logic [WINDOW_ADDR_W-1:0] q_r;
  logic [3:0] log2_points;
  logic [9:0] last_q;
  fft_size_e read_size;
  logic [9:0] read_tap_window;
  logic [2:0] read_num_layers;
  logic read_bank;
  logic [WINDOW_ADDR_W-1:0] q;
  logic [1:0] block;
  logic read_end;
  logic read;
  logic [READ_LATENCY:0] read_valid_r;
  logic [READ_LATENCY:0] read_first_r;
  logic [READ_LATENCY:0][NUM_LAYERS-1:0] read_keep_r;
  logic [READ_LATENCY:0][ANGLE_W-1:0] read_alpha_r;
  logic [1:0][NUM_LAYERS-1:0][2*TAP_W-1:0] bank_rdata;
  tap_iq_t [NUM_LAYERS-1:0] window_value_r;
  logic [ANGLE_W-1:0] replica_alpha;
  logic [READ_LATENCY-1:0] bank_pipe;
  logic bank_pipe_r;
  logic [21:0] replica_exponent;
  logic tag_push;
  layer_tag_t tag_push_data;

  // layer transforms
  logic [NUM_LAYERS-1:0] replica_valid;
  logic [NUM_LAYERS-1:0] replica_first;
  layer_data_t [NUM_LAYERS-1:0] replica_re;
  layer_data_t [NUM_LAYERS-1:0] replica_im;
  logic [NUM_LAYERS-1:0] layer_valid;
  logic [NUM_LAYERS-1:0] layer_first;
  layer_data_t [NUM_LAYERS-1:0] layer_re;
  layer_data_t [NUM_LAYERS-1:0] layer_im;

  // output side
  logic out_tag_valid;
  logic out_tag_pop;
  layer_tag_t out_tag;
  layer_tag_t out_tag_r;
  logic [1:0] out_block_r;
  logic [8:0] out_position_r;
  logic [8:0] out_position;
  logic [1:0] out_block;
  logic [10:0] m;
  logic [3:0] out_log2_points;
  logic [11:0] out_points;
  logic [9:0] out_lead;
  logic ramp_in_valid_r;
  logic ramp_in_end_r;
  logic [1:0] ramp_block_r;
  logic [8:0] ramp_position_r;
  logic [ANT_W-1:0] ramp_in_antenna_r;
  layer_data_t [NUM_LAYERS-1:0] ramp_in_re_r;
  layer_data_t [NUM_LAYERS-1:0] ramp_in_im_r;
  logic [RAMP_LATENCY-1:0][ANT_W-1:0] ramp_antenna_r;
  logic [TWIDDLE_LATENCY-1:0][ANT_W-1:0] post_antenna_r;
  logic [ANT_W-1:0] wr_antenna_r;
  logic tag_push_ready;
  logic [RAMP_LATENCY-1:0] ramp_valid_r;
  logic [RAMP_LATENCY-1:0] ramp_end_r;
  logic [RAMP_LATENCY-1:0][10:0] ramp_m_r;
  layer_data_t [RAMP_LATENCY-1:0][NUM_LAYERS-1:0] ramp_re_r;
  layer_data_t [RAMP_LATENCY-1:0][NUM_LAYERS-1:0] ramp_im_r;
  logic [17:0] ramp_product_r;
  logic [NUM_LAYERS-1:0][ANGLE_W-1:0] ramp_alpha_r;
  logic [TWIDDLE_LATENCY-1:0][10:0] post_m_r;
  logic [NUM_LAYERS-1:0][1:0] estimate_tag;
  chan_t [NUM_LAYERS-1:0] estimate;
  logic [10:0] post_m;
  logic [11:0] half_sc;
  logic used;
  sc_t sc;
  logic [RING_W:0] entry;
  logic wr_valid_r;
  ring_addr_t wr_entry_r;
  chan_t [NUM_LAYERS-1:0] wr_data_r;
  logic done_r;

  // window banks: the taps fill one while the replicator reads the other
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
      logic write;
      logic read_here;

      assign write = i_window_write && i_window_bank == 1'(bank) && i_window_layer == LAYER_W'(layer);
      assign read_here = read && read_bank == 1'(bank);

      bnc_ram_1p #(
          .DEPTH  (WINDOW_DEPTH),
          .WIDTH  (2 * TAP_W),
          .OUT_REG(1'b1)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (write || read_here),
          .i_we   (write),
          .i_addr (write ? i_window_addr : q),
          .i_wdata(i_window_data),
          .o_rdata(bank_rdata[bank][layer])
      );

      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read_here));
    end
  end

  // replicator: block c feeds v(q) W_N^(q c) for q = 0 to N/4 - 1, reading from the start cycle
  assign read_size = i_start ? i_start_tag.cfg.fft_size : size_r;
  assign read_tap_window = i_start ? i_start_tag.cfg.tap_window : tap_window_r;
  assign read_num_layers = i_start ? i_start_tag.cfg.num_layers : num_layers_r;
  assign read_bank = i_start ? i_start_bank : bank_r;
  assign q = i_start ? '0 : q_r;
  assign block = i_start ? '0 : block_r;
  assign log2_points = 4'(9 + int'(read_size));
  assign last_q = 10'(fft_points(read_size) >> 2) - 1'b1;
  assign read = i_start || busy_r;
  assign read_end = read && 10'(q) == last_q && block == 2'd3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      block_r <= '0;
      q_r <= '0;
    end else if (read) begin
      busy_r <= !read_end;
      q_r <= q + 1'b1;
      block_r <= block;
      if (10'(q) == last_q) begin
        q_r <= '0;
        block_r <= block + 1'b1;
      end
    end
  end

  // the frame's ring region is taken when antenna 0 starts
  assign o_alloc = i_start && i_start_tag.antenna == '0;
  assign o_alloc_size = i_start_tag.cfg.num_sc;
  assign tag_push = i_start;

  always_comb begin
    tag_push_data.cfg = i_start_tag.cfg;
    tag_push_data.antenna = i_start_tag.antenna;
    tag_push_data.base = base_r;
    tag_push_data.lost = lost_r;
    if (o_alloc) begin
      tag_push_data.base = i_alloc_base;
      tag_push_data.lost = i_alloc_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      size_r <= i_start_tag.cfg.fft_size;
      tap_window_r <= i_start_tag.cfg.tap_window;
      num_layers_r <= i_start_tag.cfg.num_layers;
      base_r <= tag_push_data.base;
      lost_r <= tag_push_data.lost;
      bank_r <= i_start_bank;
    end
  end

  assign replica_exponent = 22'(q) * 22'(block);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      read_first_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[READ_LATENCY-1:0], read};
      read_first_r <= {read_first_r[READ_LATENCY-1:0], read && q == '0};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      read_keep_r[0][layer] <= 10'(q) < read_tap_window && 3'(layer) < read_num_layers;
    end
    read_keep_r[READ_LATENCY:1] <= read_keep_r[READ_LATENCY-1:0];
    read_alpha_r[0] <= ANGLE_W'(replica_exponent << (4'd12 - log2_points));
    read_alpha_r[READ_LATENCY:1] <= read_alpha_r[READ_LATENCY-1:0];
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      window_value_r[layer] <= read_keep_r[READ_LATENCY-1][layer] ? bank_rdata[bank_pipe_r][layer] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_pipe <= {bank_pipe[READ_LATENCY-2:0], read_bank};
  end

  assign bank_pipe_r   = bank_pipe[READ_LATENCY-1];
  assign replica_alpha = read_alpha_r[READ_LATENCY];

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_transform
    bnc_fft_twiddle #(
        .WIDTH(TAP_W),
        .OUT_W(LAYER_DATA_W),
        .SHIFT(TWIDDLE_FRAC),
        .TAG_W(2)
    ) u_replica (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_tag  ({read_valid_r[READ_LATENCY], read_first_r[READ_LATENCY]}),
        .i_re   (window_value_r[layer].re),
        .i_im   (window_value_r[layer].im),
        .i_alpha(replica_alpha),
        .o_tag  ({replica_valid[layer], replica_first[layer]}),
        .o_re   (replica_re[layer]),
        .o_im   (replica_im[layer])
    );

    bnc_fft #(
        .LOG2_MAX(LAYER_LOG2_MAX),
        .IN_W    (LAYER_DATA_W),
        .GROW    ('0),
        .SCALE   ('0)
    ) u_fft (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(replica_valid[layer]),
        .i_first(replica_first[layer]),
        .i_re   (replica_re[layer]),
        .i_im   (replica_im[layer]),
        .o_valid(layer_valid[layer]),
        .o_first(layer_first[layer]),
        .o_re   (layer_re[layer]),
        .o_im   (layer_im[layer])
    );
  end

  bnc_fifo #(
      .WIDTH($bits(layer_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tag_push),
      .o_push_ready(tag_push_ready),
      .i_push_data (tag_push_data),
      .o_pop_valid (out_tag_valid),
      .i_pop_ready (out_tag_pop),
      .o_pop_data  (out_tag),
      .o_count     ()
  );

  // output position: block c, in-block position r, m = c + 4 bitreverse(r)
  assign out_tag_pop = layer_valid[0] && layer_first[0] && out_block_r == 2'd3;
  assign out_position = layer_first[0] ? '0 : out_position_r + 1'b1;
  assign out_block = layer_first[0] ? out_block_r + 1'b1 : out_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_block_r <= 2'd3;
      out_position_r <= '0;
    end else if (layer_valid[0]) begin
      out_block_r <= out_block;
      out_position_r <= out_position;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_tag_pop) begin
      out_tag_r <= out_tag;
    end
  end

  // ramp W_N^(-m lead) and (-j)^(l K/2) in one twiddle per layer
  assign out_log2_points = 4'(9 + int'(out_tag_r.cfg.fft_size));
  assign out_points = fft_points(out_tag_r.cfg.fft_size);
  assign out_lead = window_lead(out_tag_r.cfg.tap_window);
  assign m = 11'(ramp_block_r) + 11'({bit_reverse(
      11'(ramp_position_r), int'(out_log2_points) - 2
  ), 2'b00});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_in_valid_r <= 1'b0;
      ramp_in_end_r <= 1'b0;
      ramp_valid_r <= '0;
      ramp_end_r <= '0;
    end else begin
      ramp_in_valid_r <= layer_valid[0];
      ramp_in_end_r <= layer_valid[0] && out_block == 2'd3 && 10'(out_position) == 10'(fft_points(
          out_tag_pop ? out_tag.cfg.fft_size : out_tag_r.cfg.fft_size
      ) >> 2) - 1'b1;
      ramp_valid_r <= {ramp_valid_r[RAMP_LATENCY-2:0], ramp_in_valid_r};
      ramp_end_r <= {ramp_end_r[RAMP_LATENCY-2:0], ramp_in_end_r};
    end
  end

  // the antenna travels with each value, since antennas can meet back to back here
  always_ff @(posedge i_clk) begin
    ramp_in_antenna_r <= out_tag_pop ? out_tag.antenna : out_tag_r.antenna;
    ramp_antenna_r <= {ramp_antenna_r[RAMP_LATENCY-2:0], ramp_in_antenna_r};
    post_antenna_r <= {post_antenna_r[TWIDDLE_LATENCY-2:0], ramp_antenna_r[RAMP_LATENCY-1]};
    ramp_block_r <= out_block;
    ramp_position_r <= out_position;
    ramp_in_re_r <= layer_re;
    ramp_in_im_r <= layer_im;
    ramp_m_r <= {ramp_m_r[RAMP_LATENCY-2:0], m};
    ramp_re_r <= {ramp_re_r[RAMP_LATENCY-2:0], ramp_in_re_r};
    ramp_im_r <= {ramp_im_r[RAMP_LATENCY-2:0], ramp_in_im_r};
    ramp_product_r <= 18'(ramp_m_r[0]) * 18'(out_lead);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      ramp_alpha_r[layer] <= ANGLE_W'(((~ramp_product_r + 1'b1) & 18'(out_points - 1'b1)) <<
                                      (4'd12 - out_log2_points)) +
          ANGLE_W'({2'(layer * int'(out_tag_r.cfg.num_sc[SC_W-1:1])), 10'b0});
    end
  end

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_ramp
    bnc_fft_twiddle #(
        .WIDTH(LAYER_DATA_W),
        .OUT_W(CHAN_W),
        .SHIFT(RAMP_SHIFT),
        .TAG_W(2)
    ) u_ramp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_tag  ({ramp_valid_r[RAMP_LATENCY-1], ramp_end_r[RAMP_LATENCY-1]}),
        .i_re   (ramp_re_r[RAMP_LATENCY-1][layer]),
        .i_im   (ramp_im_r[RAMP_LATENCY-1][layer]),
        .i_alpha(ramp_alpha_r[layer]),
        .o_tag  (estimate_tag[layer]),
        .o_re   (estimate[layer].re),
        .o_im   (estimate[layer].im)
    );
  end

  always_ff @(posedge i_clk) begin
    post_m_r <= {post_m_r[TWIDDLE_LATENCY-2:0], ramp_m_r[RAMP_LATENCY-1]};
  end

  // position m holds subcarrier m below K/2 and m - 1 above, DC sits at K/2
  assign post_m = post_m_r[TWIDDLE_LATENCY-1];
  assign half_sc = 12'(out_tag_r.cfg.num_sc[SC_W-1:1]);
  assign used = estimate_tag[0][1] && 12'(post_m) != half_sc && 12'(post_m) <= {half_sc[10:0], 1'b0};
  assign sc = (12'(post_m) < half_sc) ? SC_W'(post_m) : SC_W'(post_m - 1'b1);
  assign entry = (RING_W + 1)'(out_tag_r.base) + (RING_W + 1)'(sc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      wr_valid_r <= used && !out_tag_r.lost;
      done_r <= estimate_tag[0][1] && estimate_tag[0][0];
    end
  end

  always_ff @(posedge i_clk) begin
    wr_entry_r <= (entry >= (RING_W + 1)'(RING_ENTRIES)) ? RING_W'(entry - (RING_W + 1)'(RING_ENTRIES)) :
        RING_W'(entry);
    wr_data_r <= estimate;
    wr_antenna_r <= post_antenna_r[TWIDDLE_LATENCY-1];
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_entry = wr_entry_r;
  assign o_wr_antenna = wr_antenna_r;
  assign o_wr_data = wr_data_r;
  assign o_done = done_r;
  always_comb begin
    o_done_tag = out_tag_r;
    o_done_tag.antenna = wr_antenna_r;
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_tag_pop |-> out_tag_valid);

  // the four layer pipelines run in step
  for (genvar layer = 1; layer < NUM_LAYERS; layer++) begin : g_step_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        layer_valid[layer] == layer_valid[0] && layer_first[layer] == layer_first[0] &&
        estimate_tag[layer] == estimate_tag[0]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> tag_push_ready);

  // the replicator never reads the bank that the taps are filling
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read && i_window_write |-> i_window_bank != read_bank);

endmodule
