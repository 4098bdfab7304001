module bnc_chest_lane
  import bnc_pkg::*;
  import bnc_front_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic         [               1:0][   INTERVAL_W-1:0] i_arrived,
    input  logic         [               1:0]                    i_antenna_done,
    input  logic         [               1:0]                    i_antenna_frame,
    input  interval_t    [               1:0][INTERVALS_MAX-1:0] i_table,
    input  logic         [               1:0][   INTERVAL_W-1:0] i_table_count,
    input  logic         [               1:0]                    i_table_done,
    input  chest_frame_t [               1:0]                    i_frames,
    output logic                                                 o_despread_read,
    output logic                                                 o_despread_select,
    output sc_t                                                  o_despread_addr,
    input  tap_iq_t      [               1:0]                    i_despread_data,
    output logic                                                 o_end_read,
    output logic                                                 o_end_select,
    output logic         [    END_ADDR_W-1:0]                    o_end_addr,
    input  tap_iq_t      [               1:0]                    i_end_data,
    output logic                                                 o_wr_valid,
    output logic                                                 o_wr_zero,
    output ring_addr_t                                           o_wr_entry,
    output logic         [         ANT_W-1:0]                    o_wr_antenna,
    output chan_t        [    NUM_LAYERS-1:0]                    o_wr_data,
    output logic                                                 o_noise_valid,
    output logic                                                 o_noise_frame,
    output logic         [    INTERVAL_W-1:0]                    o_noise_slot,
    output logic         [      ENERGY_W-1:0]                    o_noise_energy,
    output logic         [NOISE_WEIGHT_W-1:0]                    o_noise_weight,
    output logic                                                 o_frame_done,
    output logic                                                 o_frame_done_frame,
    output logic                                                 o_busy,
    output logic                                                 o_busy_frame,
    output logic                                                 o_busy_select
);

  localparam int READ_LATENCY = 2;
  localparam int BRIDGE_LATENCY = 18;
  localparam int TAG_DEPTH = 32;
  localparam int OUTSTANDING_W = 6;
  localparam int ROOM_W = WINDOW_ADDR_W + 1;
  // taps added to every scaled window to hold the bridge residual around each response
  localparam int WINDOW_MARGIN = 16;

  typedef enum logic [1:0] {
    SEQ_BLOCKS,
    SEQ_FINISH
  } seq_state_e;

  // block waiting for or holding a coefficient set
  typedef struct packed {
    logic                  select;
    logic [INTERVAL_W-1:0] slot;
    interval_t             interval;
    logic [QUARTER_W-1:0]  width;
    logic [QUARTER_W-1:0]  noise_low;
    logic [QUARTER_W-1:0]  noise_high;
    logic [1:0]            bin_phase;
  } prepared_t;

  // sequencer
  seq_state_e seq_state_r;
  logic seq_frame_r;
  logic seq_select_r;
  logic [INTERVAL_W-1:0] seq_index_r;
  logic [1:0][INTERVAL_W-1:0] arrived_r;
  logic [1:0] antenna_done_r;
  logic [1:0] antenna_frame_r;
  interval_t seq_interval_r;
  logic seq_settled_r;
  logic antenna_current;
  logic block_available;
  logic antenna_finished;
  chest_frame_t seq_cfg;
  interval_t seq_interval;
  prepared_t prepared;
  prepared_t prepared_r[2];
  logic [1:0] ready_r;
  logic prep_set_r;
  logic prep_busy;
  logic prep_done;
  logic prep_start;
  logic end_select_r;
  logic [READ_LATENCY-1:0] end_select_pipe_r;
  logic end_data_select;

  // window width, noise taps and bin of a block
  logic [3:0] log2_points;
  logic [3:0] shift;
  logic [QUARTER_W-1:0] quarter;
  logic [10:0] widened;
  logic [QUARTER_W-1:0] width_limit;
  logic [QUARTER_W-1:0] width;
  logic [QUARTER_W:0] gap;
  logic [QUARTER_W-1:0] third;
  logic [QUARTER_W-1:0] two_thirds;
  sc_t half_sc;

  // streamer
  logic stream_set_r;
  logic stream_active_r;
  logic stream_select_r;
  interval_t stream_interval_r;
  sc_t stream_m_r;
  logic [10:0] stream_size;
  logic stream_last;
  logic stream_free;
  logic stream_start;
  logic stream_valid;
  sc_t stream_m;
  logic stream_bridge;
  logic [ROOM_W-1:0] reserved_r;
  logic [WINDOW_ADDR_W-1:0] window_ptr_r;
  chest_block_t start_tag;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [BRIDGE_LATENCY-1:0] align_valid_r;
  logic [BRIDGE_LATENCY-1:0] align_first_r;
  logic [BRIDGE_LATENCY-1:0] align_bridge_r;
  logic [READ_LATENCY-1:0] read_select_r;
  tap_iq_t [BRIDGE_LATENCY-READ_LATENCY-1:0] value_r;
  tap_iq_t fill;
  tap_iq_t block_value;

  // transforms
  logic tag_push_ready;
  logic tag_valid;
  logic tag_pop;
  chest_block_t tag;
  logic ifft_valid;
  logic ifft_first;
  tap_t ifft_re;
  tap_t ifft_im;
  logic window_write;
  logic [LAYER_W-1:0] window_layer;
  logic [WINDOW_ADDR_W-1:0] window_addr;
  tap_iq_t window_data;
  logic taps_done;
  chest_block_t taps_tag;
  logic [ENERGY_W-1:0] taps_energy;
  logic free;
  logic [QUARTER_W-1:0] free_width;
  logic layer_wr_valid;
  ring_addr_t layer_wr_entry;
  logic [ANT_W-1:0] layer_wr_antenna;
  chan_t [NUM_LAYERS-1:0] layer_wr_data;
  logic written;

  // noise weight
  logic [DEFICIT_INDEX_W-1:0] deficit_index;
  logic [DEFICIT_W-1:0] deficit;
  logic [DEFICIT_W-1:0] deficit_r;
  logic [NOISE_WEIGHT_W-1:0] nominal_r;
  logic [1:0] noise_valid_r;
  logic [1:0] noise_frame_r;
  logic [1:0][INTERVAL_W-1:0] noise_slot_r;
  logic [ENERGY_W-1:0] energy_r[2];
  logic weighted_r;
  logic [NOISE_WEIGHT_W-1:0] weight_r;

  // zero writer
  logic zero_done_r;
  logic zero_active_r;
  logic zero_select_r;
  sc_t zero_sc_r;
  logic [INTERVAL_W-1:0] zero_index_r;
  logic [INTERVAL_W-1:0] table_count;
  sc_t zero_first_r;
  sc_t zero_length_r;
  logic zero_fresh_r;
  logic zero_skip;
  logic zero_write;
  logic [RING_W:0] zero_entry;
  logic frame_done_r;
  logic frame_done_frame_r;
  logic wr_valid_r;
  logic wr_zero_r;
  ring_addr_t wr_entry_r;
  logic [ANT_W-1:0] wr_antenna_r;
  chan_t [NUM_LAYERS-1:0] wr_data_r;

  // next block: intervals of the lane's first antenna, then of its second
  // The table entry is read a cycle ahead and the arrival counts are taken a cycle late, so the
  // entry of a block that has just arrived is already written when the block is set up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= '0;
      antenna_done_r <= '0;
      antenna_frame_r <= '1;
      seq_settled_r <= 1'b0;
    end else begin
      arrived_r <= i_arrived;
      antenna_done_r <= i_antenna_done;
      antenna_frame_r <= i_antenna_frame;
      seq_settled_r <= !(prep_start || antenna_finished || frame_done_r);
    end
  end

  always_ff @(posedge i_clk) begin
    seq_interval_r <= i_table[seq_frame_r][seq_index_r];
  end

  assign antenna_current = antenna_frame_r[seq_select_r] == seq_frame_r;
  assign block_available = seq_state_r == SEQ_BLOCKS && antenna_current && seq_settled_r &&
      arrived_r[seq_select_r] > seq_index_r;
  assign antenna_finished = seq_state_r == SEQ_BLOCKS && antenna_current && antenna_done_r[seq_select_r] &&
      arrived_r[seq_select_r] == seq_index_r;
  assign seq_cfg = i_frames[seq_frame_r];
  assign seq_interval = seq_interval_r;

  assign prep_start = block_available && !prep_busy && !ready_r[prep_set_r] &&
      !(stream_active_r && stream_set_r == prep_set_r);

  // W_P = min(ceil(W P / N) + 16, 7P / 32), noise taps in the middle third of the gap
  assign log2_points = 4'(9 + int'(seq_cfg.cfg.fft_size));
  assign shift = log2_points - seq_interval.log2_size;
  assign quarter = QUARTER_W'((11'd1 << (seq_interval.log2_size - LOG2_W'(2))));
  assign widened = (11'(seq_cfg.cfg.tap_window) + (11'(WINDOW_MARGIN + 1) << shift) - 1'b1) >> shift;
  assign width_limit = quarter - (quarter >> 3);
  assign width = (widened > 11'(width_limit)) ? width_limit : QUARTER_W'(widened);
  assign gap = (QUARTER_W + 1)'(quarter) - (QUARTER_W + 1)'(width);
  assign third = QUARTER_W'((20'(gap) * 20'd683) >> 11);
  assign two_thirds = QUARTER_W'((20'({gap, 1'b0}) * 20'd683) >> 11);
  assign half_sc = seq_cfg.cfg.num_sc >> 1;

  always_comb begin
    prepared.select = seq_select_r;
    prepared.slot = seq_index_r;
    prepared.interval = seq_interval;
    prepared.width = width;
    prepared.noise_low = width + third;
    prepared.noise_high = width + two_thirds;
    prepared.bin_phase = 2'(seq_interval.first - half_sc + SC_W'(seq_interval.first >= half_sc));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_state_r  <= SEQ_BLOCKS;
      seq_frame_r  <= 1'b0;
      seq_select_r <= 1'b0;
      seq_index_r  <= '0;
      prep_set_r   <= 1'b0;
    end else begin
      if (prep_start) begin
        seq_index_r <= seq_index_r + 1'b1;
        prep_set_r  <= !prep_set_r;
      end
      if (antenna_finished) begin
        seq_index_r <= '0;
        if (seq_select_r) begin
          seq_state_r <= SEQ_FINISH;
        end else begin
          seq_select_r <= 1'b1;
        end
      end
      if (frame_done_r) begin
        seq_state_r  <= SEQ_BLOCKS;
        seq_frame_r  <= !seq_frame_r;
        seq_select_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_start) begin
      prepared_r[prep_set_r] <= prepared;
    end
  end

  bnc_chest_bridge u_bridge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_prep_start    (prep_start),
      .i_prep_set      (prep_set_r),
      .i_prep_slot     (seq_index_r),
      .i_prep_length   (seq_interval.length),
      .i_prep_log2_size(seq_interval.log2_size),
      .o_prep_busy     (prep_busy),
      .o_prep_done     (prep_done),
      .o_end_read      (o_end_read),
      .o_end_addr      (o_end_addr),
      .i_end_data      (i_end_data[end_data_select]),
      .i_valid         (stream_valid),
      .i_start         (stream_start),
      .i_bridge        (stream_bridge),
      .i_set           (stream_start ? !stream_set_r : stream_set_r),
      .i_class         (stream_m[1:0]),
      .o_fill          (fill)
  );

  // the end-value store read follows the antenna of the block being prepared

  always_ff @(posedge i_clk) begin
    if (prep_start) begin
      end_select_r <= seq_select_r;
    end
    end_select_pipe_r <= {end_select_pipe_r[READ_LATENCY-2:0], end_select_r};
  end

  assign o_end_select = end_select_r;
  assign end_data_select = end_select_pipe_r[READ_LATENCY-1];

  // sets become ready when prepared and free again when their block starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      if (prep_done) begin
        ready_r[!prep_set_r] <= 1'b1;
      end
      if (stream_start) begin
        ready_r[!stream_set_r] <= 1'b0;
      end
    end
  end

  // a block enters the inverse transform when its set is ready, the previous block has
  // entered and every window store has room for its taps
  assign stream_size = 11'd1 << stream_interval_r.log2_size;
  assign stream_last = stream_active_r && 11'(stream_m_r) == stream_size - 1'b1;
  assign stream_free = !stream_active_r || stream_last;
  assign stream_start = stream_free && ready_r[!stream_set_r] &&
      reserved_r + ROOM_W'(prepared_r[!stream_set_r].width) <= ROOM_W'(WINDOW_TAPS) && tag_push_ready;
  assign stream_valid = stream_start || stream_active_r && !stream_last;
  assign stream_m = stream_start ? '0 : stream_m_r + 1'b1;
  assign stream_bridge = !stream_start && stream_m >= stream_interval_r.length;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_active_r <= 1'b0;
      stream_set_r <= 1'b1;
      stream_m_r <= '0;
      reserved_r <= '0;
      window_ptr_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (stream_start) begin
        stream_active_r <= 1'b1;
        stream_set_r <= !stream_set_r;
        window_ptr_r <= window_ptr_r + WINDOW_ADDR_W'(prepared_r[!stream_set_r].width);
      end else if (stream_last) begin
        stream_active_r <= 1'b0;
      end
      if (stream_valid) begin
        stream_m_r <= stream_m;
      end
      reserved_r <= reserved_r + (stream_start ? ROOM_W'(prepared_r[!stream_set_r].width) : '0) -
          (free ? ROOM_W'(free_width) : '0);
      outstanding_r <= outstanding_r + OUTSTANDING_W'(stream_start) - OUTSTANDING_W'(written);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      stream_select_r   <= prepared_r[!stream_set_r].select;
      stream_interval_r <= prepared_r[!stream_set_r].interval;
    end
  end

  always_comb begin
    start_tag.frame = seq_frame_r;
    start_tag.antenna = ANT_W'(LANE + 2 * int'(prepared_r[!stream_set_r].select));
    start_tag.slot = prepared_r[!stream_set_r].slot;
    start_tag.first = prepared_r[!stream_set_r].interval.first;
    start_tag.length = prepared_r[!stream_set_r].interval.length;
    start_tag.log2_size = prepared_r[!stream_set_r].interval.log2_size;
    start_tag.width = prepared_r[!stream_set_r].width;
    start_tag.noise_low = prepared_r[!stream_set_r].noise_low;
    start_tag.noise_high = prepared_r[!stream_set_r].noise_high;
    start_tag.window_base = window_ptr_r;
    start_tag.num_layers = seq_cfg.cfg.num_layers;
    start_tag.bin_phase = prepared_r[!stream_set_r].bin_phase;
    start_tag.base = seq_cfg.base;
    start_tag.lost = seq_cfg.lost;
    start_tag.weighted = LANE == 0 && !prepared_r[!stream_set_r].select;
  end

  // interval values from the despread buffer, then the bridge
  assign o_despread_read = stream_valid && !stream_bridge;
  assign o_despread_select = stream_start ? prepared_r[!stream_set_r].select : stream_select_r;
  assign o_despread_addr = (stream_start ? prepared_r[!stream_set_r].interval.first : stream_interval_r.first) +
      stream_m;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= '0;
      align_first_r <= '0;
    end else begin
      align_valid_r <= {align_valid_r[BRIDGE_LATENCY-2:0], stream_valid};
      align_first_r <= {align_first_r[BRIDGE_LATENCY-2:0], stream_start};
    end
  end

  always_ff @(posedge i_clk) begin
    align_bridge_r <= {align_bridge_r[BRIDGE_LATENCY-2:0], stream_bridge};
    read_select_r <= {read_select_r[READ_LATENCY-2:0], o_despread_select};
    value_r <= {
      value_r[BRIDGE_LATENCY-READ_LATENCY-2:0], i_despread_data[read_select_r[READ_LATENCY-1]]
    };
  end

  assign block_value = align_bridge_r[BRIDGE_LATENCY-1] ? fill : value_r[BRIDGE_LATENCY-READ_LATENCY-1];

  bnc_fifo #(
      .WIDTH($bits(chest_block_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stream_start),
      .o_push_ready(tag_push_ready),
      .i_push_data (start_tag),
      .o_pop_valid (tag_valid),
      .i_pop_ready (tag_pop),
      .o_pop_data  (tag),
      .o_count     ()
  );

  // re and im swapped, so the forward transform computes the inverse
  bnc_fft #(
      .LOG2_MAX(FFT_LOG2_MAX),
      .SKIP    (IFFT_SKIP),
      .IN_W    (TAP_W),
      .GROW    ('0),
      .SCALE   ('1)
  ) u_ifft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(align_valid_r[BRIDGE_LATENCY-1]),
      .i_first(align_first_r[BRIDGE_LATENCY-1]),
      .i_re   (block_value.im),
      .i_im   (block_value.re),
      .o_valid(ifft_valid),
      .o_first(ifft_first),
      .o_re   (ifft_re),
      .o_im   (ifft_im)
  );

  bnc_chest_taps u_taps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fft_valid   (ifft_valid),
      .i_fft_first   (ifft_first),
      .i_fft_re      (ifft_re),
      .i_fft_im      (ifft_im),
      .i_tag         (tag),
      .o_tag_pop     (tag_pop),
      .o_window_write(window_write),
      .o_window_layer(window_layer),
      .o_window_addr (window_addr),
      .o_window_data (window_data),
      .o_done        (taps_done),
      .o_done_tag    (taps_tag),
      .o_done_energy (taps_energy)
  );

  bnc_chest_layers u_layers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_window_write(window_write),
      .i_window_layer(window_layer),
      .i_window_addr (window_addr),
      .i_window_data (window_data),
      .i_push        (taps_done),
      .i_push_tag    (taps_tag),
      .o_free        (free),
      .o_free_width  (free_width),
      .o_wr_valid    (layer_wr_valid),
      .o_wr_entry    (layer_wr_entry),
      .o_wr_antenna  (layer_wr_antenna),
      .o_wr_data     (layer_wr_data),
      .o_written     (written)
  );

  // weight max(16 M L - F(P, W_P), 0) of the blocks of antenna 0
  assign deficit_index = DEFICIT_INDEX_W'((11'd1 << (taps_tag.log2_size - LOG2_W'(2))) - 11'd16 +
                                          11'(taps_tag.width) - 11'd1);

  bnc_chest_deficit u_deficit (
      .i_index  (deficit_index),
      .o_deficit(deficit)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_valid_r <= '0;
    end else begin
      noise_valid_r <= {noise_valid_r[0], taps_done};
    end
  end

  always_ff @(posedge i_clk) begin
    deficit_r <= deficit;
    nominal_r <= (NOISE_WEIGHT_W'(taps_tag.noise_high - taps_tag.noise_low) << 6) * NOISE_WEIGHT_W'(taps_tag.length);
    weighted_r <= taps_tag.weighted;
    energy_r[0] <= taps_energy;
    energy_r[1] <= energy_r[0];
    noise_frame_r <= {noise_frame_r[0], taps_tag.frame};
    noise_slot_r <= {noise_slot_r[0], taps_tag.slot};
    weight_r <= (!weighted_r || nominal_r < NOISE_WEIGHT_W'(deficit_r)) ? '0 : nominal_r - NOISE_WEIGHT_W'(deficit_r);
  end

  assign o_noise_valid = noise_valid_r[1];
  assign o_noise_frame = noise_frame_r[1];
  assign o_noise_slot = noise_slot_r[1];
  assign o_noise_energy = energy_r[1];
  assign o_noise_weight = weight_r;

  // unallocated entries of both antennas are written with zero in free cycles
  assign zero_skip = zero_active_r && zero_fresh_r && zero_index_r < INTERVAL_W'(INTERVALS_MAX) &&
      zero_index_r < table_count && zero_first_r == zero_sc_r && zero_sc_r != seq_cfg.cfg.num_sc;
  assign table_count = i_table_count[seq_frame_r];
  assign zero_write = zero_active_r && zero_fresh_r && !zero_skip && zero_sc_r != seq_cfg.cfg.num_sc &&
      !layer_wr_valid;
  assign zero_entry = (RING_W + 1)'(seq_cfg.base) + (RING_W + 1)'(zero_sc_r);


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_done_r <= 1'b0;
      zero_active_r <= 1'b0;
      zero_select_r <= 1'b0;
      zero_sc_r <= '0;
      zero_index_r <= '0;
      zero_fresh_r <= 1'b0;
    end else begin
      zero_fresh_r <= 1'b1;
      if (frame_done_r) begin
        zero_done_r <= 1'b0;
      end else if (!zero_done_r && !zero_active_r && i_table_done[seq_frame_r]) begin
        zero_active_r <= !seq_cfg.lost;
        zero_done_r <= seq_cfg.lost;
        zero_select_r <= 1'b0;
        zero_sc_r <= '0;
        zero_index_r <= '0;
        zero_fresh_r <= 1'b0;
      end else if (zero_active_r) begin
        if (zero_skip) begin
          zero_sc_r <= zero_first_r + zero_length_r;
          zero_index_r <= zero_index_r + 1'b1;
          zero_fresh_r <= 1'b0;
        end else if (zero_sc_r == seq_cfg.cfg.num_sc) begin
          zero_sc_r <= '0;
          zero_index_r <= '0;
          zero_fresh_r <= 1'b0;
          zero_select_r <= 1'b1;
          if (zero_select_r) begin
            zero_active_r <= 1'b0;
            zero_done_r   <= 1'b1;
          end
        end else if (zero_write) begin
          zero_sc_r <= zero_sc_r + 1'b1;
        end
      end
    end
  end

  // the entry that a skip compares with is read a cycle ahead, so a skip is followed by one idle cycle
  always_ff @(posedge i_clk) begin
    zero_first_r  <= i_table[seq_frame_r][zero_index_r].first;
    zero_length_r <= i_table[seq_frame_r][zero_index_r].length;
  end

  // estimates first, zeros in the free cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= layer_wr_valid || zero_write;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_zero_r <= !layer_wr_valid;
    wr_entry_r <= layer_wr_entry;
    wr_antenna_r <= layer_wr_antenna;
    wr_data_r <= layer_wr_data;
    if (!layer_wr_valid) begin
      wr_entry_r <= (zero_entry >= (RING_W + 1)'(RING_ENTRIES)) ?
          RING_W'(zero_entry - (RING_W + 1)'(RING_ENTRIES)) : RING_W'(zero_entry);
      wr_antenna_r <= ANT_W'(LANE + 2 * int'(zero_select_r));
      wr_data_r <= '0;
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_zero = wr_zero_r;
  assign o_wr_entry = wr_entry_r;
  assign o_wr_antenna = wr_antenna_r;
  assign o_wr_data = wr_data_r;

  // frame done once its blocks are written and its zeros are out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_done_r <= 1'b0;
    end else begin
      frame_done_r <= !frame_done_r && seq_state_r == SEQ_FINISH && outstanding_r == '0 && zero_done_r &&
          !stream_active_r && !ready_r[0] && !ready_r[1] && !prep_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    frame_done_frame_r <= seq_frame_r;
  end

  assign o_frame_done = frame_done_r;
  assign o_frame_done_frame = frame_done_frame_r;
  assign o_busy = seq_state_r == SEQ_BLOCKS;
  assign o_busy_frame = seq_frame_r;
  assign o_busy_select = seq_select_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_start |-> tag_push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> tag_valid);

  // blocks come only from the slots of the interval table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prep_start |-> seq_index_r < INTERVAL_W'(INTERVALS_MAX) && seq_index_r < i_table_count[seq_frame_r]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= ROOM_W'(WINDOW_TAPS));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free |-> reserved_r >= ROOM_W'(free_width));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) written |-> outstanding_r != '0);

endmodule
