module bnc_chest
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input logic i_pilot_valid,
    input logic [ANT_W-1:0] i_pilot_antenna,
    input sc_t i_pilot_sc,
    input iq_t i_pilot_data,
    input logic i_pilot_last,
    input frame_cfg_t i_pilot_cfg,
    output logic o_chan_wr_valid,
    output ring_addr_t o_chan_wr_entry,
    output logic [ANT_W-1:0] o_chan_wr_antenna,
    output chan_t [NUM_LAYERS-1:0] o_chan_wr_data,
    output chan_frame_t o_chan_frame,
    input logic i_chan_release
);

  // despreading and the inverse transform
  logic tag_push_valid;
  pilot_tag_t tag_push;
  logic tag_valid;
  logic tag_pop;
  pilot_tag_t tag;
  logic tag_push_ready;
  logic ifft_in_valid;
  logic ifft_in_first;
  tap_t ifft_in_re;
  tap_t ifft_in_im;
  logic ifft_out_valid;
  logic ifft_out_first;
  tap_t ifft_out_re;
  tap_t ifft_out_im;

  // windows and layers
  logic window_write;
  logic window_bank;
  logic [LAYER_W-1:0] window_layer;
  logic [WINDOW_ADDR_W-1:0] window_addr;
  tap_iq_t window_data;
  logic taps_ready;
  logic taps_ready_bank;
  pilot_tag_t taps_ready_tag;
  logic taps_done;
  pilot_tag_t taps_tag;
  logic [NOISE_W-1:0] taps_noise;
  logic alloc;
  sc_t alloc_size;
  ring_addr_t alloc_base;
  logic alloc_lost;
  logic layers_done;
  layer_tag_t layers_tag;

  // ring regions and noise
  logic [RING_W:0] used_r;
  ring_addr_t head_r;
  logic [RING_W:0] free;
  logic [RING_W:0] head_next;
  logic region_ok;
  logic size_valid;
  sc_t size_head;
  logic [$clog2(CHAN_FRAMES+1)-1:0] size_count;
  logic size_push_ready;
  logic [NOISE_W-1:0] noise_sum_r;
  logic [NOISE_W-1:0] noise_total;
  logic noise_start;
  logic [11:0] noise_taps;
  logic [11:0] quarter;
  logic [11:0] gap_taps;
  logic noise_valid;
  logic [NOISE_VAR_W-1:0] noise_var;
  logic noise_ready_r;
  chan_frame_t frame_r;

  bnc_chest_input u_input (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pilot_valid  (i_pilot_valid),
      .i_pilot_antenna(i_pilot_antenna),
      .i_pilot_sc     (i_pilot_sc),
      .i_pilot_data   (i_pilot_data),
      .i_pilot_cfg    (i_pilot_cfg),
      .o_tag_valid    (tag_push_valid),
      .o_tag          (tag_push),
      .o_fft_valid    (ifft_in_valid),
      .o_fft_first    (ifft_in_first),
      .o_fft_re       (ifft_in_re),
      .o_fft_im       (ifft_in_im)
  );

  bnc_fifo #(
      .WIDTH($bits(pilot_tag_t)),
      .DEPTH(4)
  ) u_tag_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tag_push_valid),
      .o_push_ready(tag_push_ready),
      .i_push_data (tag_push),
      .o_pop_valid (tag_valid),
      .i_pop_ready (tag_pop),
      .o_pop_data  (tag),
      .o_count     ()
  );

  bnc_fft #(
      .LOG2_MAX(FFT_LOG2_MAX),
      .IN_W    (TAP_W),
      .GROW    ('0),
      .SCALE   ('1)
  ) u_ifft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ifft_in_valid),
      .i_first(ifft_in_first),
      .i_re   (ifft_in_re),
      .i_im   (ifft_in_im),
      .o_valid(ifft_out_valid),
      .o_first(ifft_out_first),
      .o_re   (ifft_out_re),
      .o_im   (ifft_out_im)
  );

  bnc_chest_taps u_taps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fft_valid   (ifft_out_valid),
      .i_fft_first   (ifft_out_first),
      .i_fft_re      (ifft_out_re),
      .i_fft_im      (ifft_out_im),
      .i_tag_valid   (tag_valid),
      .i_tag         (tag),
      .o_tag_pop     (tag_pop),
      .o_window_write(window_write),
      .o_window_bank (window_bank),
      .o_window_layer(window_layer),
      .o_window_addr (window_addr),
      .o_window_data (window_data),
      .o_ready       (taps_ready),
      .o_ready_bank  (taps_ready_bank),
      .o_ready_tag   (taps_ready_tag),
      .o_done        (taps_done),
      .o_done_tag    (taps_tag),
      .o_done_noise  (taps_noise)
  );

  bnc_chest_layers u_layers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_window_write(window_write),
      .i_window_bank (window_bank),
      .i_window_layer(window_layer),
      .i_window_addr (window_addr),
      .i_window_data (window_data),
      .i_start       (taps_ready),
      .i_start_bank  (taps_ready_bank),
      .i_start_tag   (taps_ready_tag),
      .o_alloc       (alloc),
      .o_alloc_size  (alloc_size),
      .i_alloc_base  (alloc_base),
      .i_alloc_lost  (alloc_lost),
      .o_wr_valid    (o_chan_wr_valid),
      .o_wr_entry    (o_chan_wr_entry),
      .o_wr_antenna  (o_chan_wr_antenna),
      .o_wr_data     (o_chan_wr_data),
      .o_done        (layers_done),
      .o_done_tag    (layers_tag)
  );

  // ring regions: K entries from the head when they are free and a frame slot is left
  assign free = (RING_W + 1)'(RING_ENTRIES) - used_r;
  assign region_ok = (RING_W + 1)'(alloc_size) <= free && size_push_ready;
  assign alloc_base = head_r;
  assign alloc_lost = !region_ok;
  assign head_next = (RING_W + 1)'(head_r) + (RING_W + 1)'(alloc_size);

  bnc_fifo #(
      .WIDTH(SC_W),
      .DEPTH(CHAN_FRAMES)
  ) u_sizes (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(alloc && region_ok),
      .o_push_ready(size_push_ready),
      .i_push_data (alloc_size),
      .o_pop_valid (size_valid),
      .i_pop_ready (i_chan_release),
      .o_pop_data  (size_head),
      .o_count     (size_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      head_r <= '0;
    end else begin
      used_r <= used_r + ((alloc && region_ok) ? (RING_W + 1)'(alloc_size) : '0) -
          ((i_chan_release && size_valid) ? (RING_W + 1)'(size_head) : '0);
      if (alloc && region_ok) begin
        head_r <= (head_next >= (RING_W + 1)'(RING_ENTRIES)) ?
            RING_W'(head_next - (RING_W + 1)'(RING_ENTRIES)) : RING_W'(head_next);
      end
    end
  end

  // noise over the four antennas of a frame, divided once per frame
  assign noise_total = (taps_tag.antenna == '0) ? taps_noise : noise_sum_r + taps_noise;
  assign noise_start = taps_done && taps_tag.antenna == ANT_W'(NUM_ANT - 1);

  // noise taps: the first half of the gap in each of the four quarters
  assign quarter = 12'(fft_points(taps_tag.cfg.fft_size) >> 2);
  assign gap_taps = (12'(taps_tag.cfg.tap_window) < quarter) ?
      (quarter - 12'(taps_tag.cfg.tap_window)) >> 1 : '0;
  assign noise_taps = gap_taps << 2;

  always_ff @(posedge i_clk) begin
    if (taps_done) begin
      noise_sum_r <= noise_total;
    end
  end

  bnc_chest_noise u_noise (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (noise_start),
      .i_energy     (noise_total),
      .i_log2_points(4'(9 + int'(taps_tag.cfg.fft_size))),
      .i_num_sc     (taps_tag.cfg.num_sc),
      .i_noise_taps (noise_taps),
      .o_valid      (noise_valid),
      .o_noise_var  (noise_var)
  );

  // frame report after the last write of antenna 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_ready_r <= 1'b0;
      frame_r.valid <= 1'b0;
    end else begin
      if (noise_start) begin
        noise_ready_r <= 1'b0;
      end else if (noise_valid) begin
        noise_ready_r <= 1'b1;
      end
      frame_r.valid <= layers_done && layers_tag.antenna == ANT_W'(NUM_ANT - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    frame_r.cfg <= layers_tag.cfg;
    frame_r.base <= layers_tag.base;
    frame_r.lost <= layers_tag.lost;
    frame_r.noise_var <= noise_var;
  end

  assign o_chan_frame = frame_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push_valid |-> tag_push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chan_release |-> size_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layers_done && layers_tag.antenna == ANT_W'(NUM_ANT - 1) |-> noise_ready_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= (RING_W + 1)'(RING_ENTRIES));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) size_count <= ($clog2(
      CHAN_FRAMES + 1
  ))'(CHAN_FRAMES));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pilot_valid |-> i_pilot_last == (i_pilot_sc == i_pilot_cfg.num_sc - 1'b1));

endmodule
