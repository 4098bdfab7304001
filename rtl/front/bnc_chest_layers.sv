module bnc_chest_layers
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_window_write,
    input  logic         [      LAYER_W-1:0] i_window_layer,
    input  logic         [WINDOW_ADDR_W-1:0] i_window_addr,
    input  tap_iq_t                          i_window_data,
    input  logic                             i_push,
    input  chest_block_t                     i_push_tag,
    output logic                             o_free,
    output logic         [    QUARTER_W-1:0] o_free_width,
    output logic                             o_wr_valid,
    output ring_addr_t                       o_wr_entry,
    output logic         [        ANT_W-1:0] o_wr_antenna,
    output chan_t        [   NUM_LAYERS-1:0] o_wr_data,
    output logic                             o_written
);

  localparam int READ_LATENCY = 2;
  localparam int QUEUE_DEPTH = 16;
  localparam int FLIGHT_DEPTH = 8;
  localparam int RAMP_SHIFT = TWIDDLE_FRAC + DESPREAD_FRAC;
  localparam int RAMP_STAGES = 3;
  localparam int BLOCK_ANGLE_BITS = BLOCK_LOG2_MAX;

  typedef logic signed [LAYER_DATA_W-1:0] layer_data_t;

  typedef struct packed {
    logic             valid;
    logic             last;
    logic             keep;
    logic [10:0]      m;
    logic [ANT_W-1:0] antenna;
    ring_addr_t       entry;
    logic [2:0]       num_layers;
  } ramp_t;

  // queue of blocks whose windows are complete
  logic queue_valid;
  logic queue_pop;
  chest_block_t queue_tag;
  logic queue_push_ready;

  // reader of the four windows
  logic busy_r;
  chest_block_t read_tag_r;
  logic [1:0] block_r;
  logic [QUARTER_W-1:0] q_r;
  logic [QUARTER_W-1:0] last_q;
  logic read_end;
  logic [READ_LATENCY:0] read_valid_r;
  logic [READ_LATENCY:0] read_first_r;
  logic [READ_LATENCY:0][NUM_LAYERS-1:0] read_keep_r;
  logic [READ_LATENCY:0][BLOCK_ANGLE_BITS-1:0] read_alpha_r;
  logic [NUM_LAYERS-1:0][2*TAP_W-1:0] window_rdata;
  tap_iq_t [NUM_LAYERS-1:0] window_value_r;
  logic free_r;
  logic [QUARTER_W-1:0] free_width_r;

  // layer transforms
  logic [NUM_LAYERS-1:0][TAP_W-1:0] window_re;
  logic [NUM_LAYERS-1:0][TAP_W-1:0] window_im;
  logic replica_valid;
  logic replica_first;
  layer_data_t [NUM_LAYERS-1:0] replica_re;
  layer_data_t [NUM_LAYERS-1:0] replica_im;
  logic layer_valid;
  logic layer_first;
  layer_data_t [NUM_LAYERS-1:0] layer_re;
  layer_data_t [NUM_LAYERS-1:0] layer_im;

  // output side
  logic flight_push_ready;
  logic flight_valid;
  logic flight_pop;
  chest_block_t flight_tag;
  chest_block_t out_tag_r;
  chest_block_t out_tag;
  logic [1:0] out_block_r;
  logic [QUARTER_W-1:0] out_position_r;
  logic [QUARTER_W-1:0] out_position;
  logic [1:0] out_block;
  logic [10:0] m;
  ramp_t ramp_in;
  ramp_t [RAMP_STAGES-1:0] ramp_r;
  layer_data_t [RAMP_STAGES-1:0][NUM_LAYERS-1:0] ramp_re_r;
  layer_data_t [RAMP_STAGES-1:0][NUM_LAYERS-1:0] ramp_im_r;
  logic [17:0] ramp_product_r;
  logic [QUARTER_W-1:0] ramp_lead_r;
  logic [LOG2_W-1:0] ramp_log2_r[2];
  logic [1:0] ramp_phase_r[2];
  logic [NUM_LAYERS-1:0][BLOCK_ANGLE_BITS-1:0] ramp_alpha_r;
  ramp_t [TWIDDLE_LATENCY-1:0] post_r;
  logic [1:0] estimate_tag;
  logic [NUM_LAYERS-1:0][CHAN_W-1:0] estimate_re;
  logic [NUM_LAYERS-1:0][CHAN_W-1:0] estimate_im;
  logic [RING_W:0] entry;
  logic wr_valid_r;
  ring_addr_t wr_entry_r;
  logic [ANT_W-1:0] wr_antenna_r;
  chan_t [NUM_LAYERS-1:0] wr_data_r;
  logic written_r;

  bnc_fifo #(
      .WIDTH($bits(chest_block_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push),
      .o_push_ready(queue_push_ready),
      .i_push_data (i_push_tag),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_tag),
      .o_count     ()
  );

  // window stores, one per layer, used as circular buffers
  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_window
    bnc_ram_1r1w #(
        .DEPTH  (WINDOW_TAPS),
        .WIDTH  (2 * TAP_W),
        .OUT_REG(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_window_write && i_window_layer == LAYER_W'(layer)),
        .i_waddr(i_window_addr),
        .i_wdata(i_window_data),
        .i_re   (busy_r),
        .i_raddr(read_tag_r.window_base + WINDOW_ADDR_W'(q_r)),
        .o_rdata(window_rdata[layer])
    );
  end

  // sub-block c feeds v(q) W_P^(q c) for q = 0 to Q - 1
  assign queue_pop = queue_valid && !busy_r && flight_push_ready;
  assign last_q = QUARTER_W'((11'd1 << (read_tag_r.log2_size - LOG2_W'(2))) - 1'b1);
  assign read_end = busy_r && q_r == last_q && block_r == 2'd3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      block_r <= '0;
      q_r <= '0;
      free_r <= 1'b0;
    end else begin
      free_r <= read_end;
      if (queue_pop) begin
        busy_r  <= 1'b1;
        block_r <= '0;
        q_r     <= '0;
      end else if (busy_r) begin
        busy_r <= !read_end;
        q_r <= q_r + 1'b1;
        if (q_r == last_q) begin
          q_r <= '0;
          block_r <= block_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      read_tag_r <= queue_tag;
    end
    free_width_r <= read_tag_r.width;
  end

  assign o_free = free_r;
  assign o_free_width = free_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      read_first_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[READ_LATENCY-1:0], busy_r};
      read_first_r <= {read_first_r[READ_LATENCY-1:0], busy_r && q_r == '0};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      read_keep_r[0][layer] <= q_r < read_tag_r.width && 3'(layer) < read_tag_r.num_layers;
    end
    read_keep_r[READ_LATENCY:1] <= read_keep_r[READ_LATENCY-1:0];
    read_alpha_r[0] <= BLOCK_ANGLE_BITS'((BLOCK_ANGLE_BITS'(q_r) * BLOCK_ANGLE_BITS'(block_r)) <<
                                         (LOG2_W'(BLOCK_ANGLE_BITS) - read_tag_r.log2_size));
    read_alpha_r[READ_LATENCY:1] <= read_alpha_r[READ_LATENCY-1:0];
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      window_value_r[layer] <= read_keep_r[READ_LATENCY-1][layer] ? window_rdata[layer] : '0;
    end
  end

  // the four layers share one angle, so one table serves them all
  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_window_value
    assign window_re[layer] = window_value_r[layer].re;
    assign window_im[layer] = window_value_r[layer].im;
  end

  bnc_fft_twiddle #(
      .WIDTH     (TAP_W),
      .OUT_W     (LAYER_DATA_W),
      .SHIFT     (TWIDDLE_FRAC),
      .TAG_W     (2),
      .ANGLE_BITS(BLOCK_ANGLE_BITS),
      .LANES     (NUM_LAYERS)
  ) u_replica (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({read_valid_r[READ_LATENCY], read_first_r[READ_LATENCY]}),
      .i_re   (window_re),
      .i_im   (window_im),
      .i_alpha({NUM_LAYERS{read_alpha_r[READ_LATENCY]}}),
      .o_tag  ({replica_valid, replica_first}),
      .o_re   (replica_re),
      .o_im   (replica_im)
  );

  bnc_fft #(
      .LOG2_MAX(FFT_LOG2_MAX),
      .SKIP    (LAYER_SKIP),
      .IN_W    (LAYER_DATA_W),
      .GROW    ('0),
      .SCALE   ('0),
      .LANES   (NUM_LAYERS)
  ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(replica_valid),
      .i_first(replica_first),
      .i_re   (replica_re),
      .i_im   (replica_im),
      .o_valid(layer_valid),
      .o_first(layer_first),
      .o_re   (layer_re),
      .o_im   (layer_im)
  );

  bnc_fifo #(
      .WIDTH($bits(chest_block_t)),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(queue_pop),
      .o_push_ready(flight_push_ready),
      .i_push_data (queue_tag),
      .o_pop_valid (flight_valid),
      .i_pop_ready (flight_pop),
      .o_pop_data  (flight_tag),
      .o_count     ()
  );

  // output position: sub-block c, in-block position r, m = c + 4 bitreverse(r)
  assign flight_pop = layer_valid && layer_first && out_block_r == 2'd3;
  assign out_tag = flight_pop ? flight_tag : out_tag_r;
  assign out_position = layer_first ? '0 : out_position_r + 1'b1;
  assign out_block = layer_first ? out_block_r + 1'b1 : out_block_r;
  assign m = 11'(out_block) + 11'({bit_reverse(
      11'(out_position), int'(out_tag.log2_size) - 2
  ), 2'b00});
  assign entry = (RING_W + 1)'(out_tag.base) + (RING_W + 1)'(out_tag.first) + (RING_W + 1)'(m);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_block_r <= 2'd3;
      out_position_r <= '0;
    end else if (layer_valid) begin
      out_block_r <= out_block;
      out_position_r <= out_position;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flight_pop) begin
      out_tag_r <= flight_tag;
    end
  end

  always_comb begin
    ramp_in.valid = layer_valid;
    ramp_in.last = layer_valid && out_block == 2'd3 &&
        11'(out_position) == (11'd1 << (out_tag.log2_size - LOG2_W'(2))) - 1'b1;
    ramp_in.keep = m < out_tag.length && !out_tag.lost;
    ramp_in.m = m;
    ramp_in.antenna = out_tag.antenna;
    ramp_in.entry = (entry >= (RING_W + 1)'(RING_ENTRIES)) ? RING_W'(entry - (RING_W + 1)'(RING_ENTRIES)) :
        RING_W'(entry);
    ramp_in.num_layers = out_tag.num_layers;
  end

  // ramp W_P^(-m lead) and (-l b0) mod 4 quarter turns in one twiddle per layer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_r <= '0;
    end else begin
      ramp_r <= {ramp_r[RAMP_STAGES-2:0], ramp_in};
    end
  end

  always_ff @(posedge i_clk) begin
    ramp_re_r <= {ramp_re_r[RAMP_STAGES-2:0], layer_re};
    ramp_im_r <= {ramp_im_r[RAMP_STAGES-2:0], layer_im};
    ramp_lead_r <= out_tag.width >> 1;
    ramp_log2_r[0] <= out_tag.log2_size;
    ramp_log2_r[1] <= ramp_log2_r[0];
    ramp_phase_r[0] <= out_tag.bin_phase;
    ramp_phase_r[1] <= ramp_phase_r[0];
    ramp_product_r <= 18'(ramp_r[0].m) * 18'(ramp_lead_r);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      ramp_alpha_r[layer] <= BLOCK_ANGLE_BITS'(((~ramp_product_r + 1'b1) & ((18'd1 << ramp_log2_r[1]) - 18'd1)) <<
                                               (LOG2_W'(BLOCK_ANGLE_BITS) - ramp_log2_r[1])) +
          BLOCK_ANGLE_BITS'({2'(-(layer * int'(ramp_phase_r[1]))), (BLOCK_ANGLE_BITS - 2)'(0)});
    end
  end

  bnc_fft_twiddle #(
      .WIDTH     (LAYER_DATA_W),
      .OUT_W     (CHAN_W),
      .SHIFT     (RAMP_SHIFT),
      .TAG_W     (2),
      .ANGLE_BITS(BLOCK_ANGLE_BITS),
      .LANES     (NUM_LAYERS)
  ) u_ramp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  ({ramp_r[RAMP_STAGES-1].valid, ramp_r[RAMP_STAGES-1].last}),
      .i_re   (ramp_re_r[RAMP_STAGES-1]),
      .i_im   (ramp_im_r[RAMP_STAGES-1]),
      .i_alpha(ramp_alpha_r),
      .o_tag  (estimate_tag),
      .o_re   (estimate_re),
      .o_im   (estimate_im)
  );

  always_ff @(posedge i_clk) begin
    post_r <= {post_r[TWIDDLE_LATENCY-2:0], ramp_r[RAMP_STAGES-1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      written_r  <= 1'b0;
    end else begin
      wr_valid_r <= estimate_tag[1] && post_r[TWIDDLE_LATENCY-1].keep;
      written_r  <= estimate_tag[1] && estimate_tag[0];
    end
  end

  always_ff @(posedge i_clk) begin
    wr_entry_r   <= post_r[TWIDDLE_LATENCY-1].entry;
    wr_antenna_r <= post_r[TWIDDLE_LATENCY-1].antenna;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      wr_data_r[layer] <= (3'(layer) < post_r[TWIDDLE_LATENCY-1].num_layers) ?
      '{re: estimate_re[layer], im: estimate_im[layer]}
      : '0;
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_entry = wr_entry_r;
  assign o_wr_antenna = wr_antenna_r;
  assign o_wr_data = wr_data_r;
  assign o_written = written_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> queue_push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_pop |-> flight_valid);

  // the replica and ramp angles are whole multiples of 2 pi / 1024
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r[0] |-> read_tag_r.log2_size <= LOG2_W'(BLOCK_LOG2_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ramp_r[1].valid |-> ramp_log2_r[1] <= LOG2_W'(BLOCK_LOG2_MAX));

endmodule
