package bnc_front_pkg;
  import bnc_pkg::*;

  // sine table and twiddles
  localparam int ANGLE_W = 12;
  localparam int TWIDDLE_FRAC = 14;
  localparam int TWIDDLE_LATENCY = 4;
  localparam int ANGLE_LATENCY = 1;

  // ingress transform
  localparam int FFT_LOG2_MAX = 11;
  localparam int INGRESS_FRAC = 3;
  localparam int INGRESS_IN_W = 17 + INGRESS_FRAC;
  localparam logic [10:0] INGRESS_GROW = 11'b010_1010_1010;
  localparam logic [10:0] INGRESS_SCALE = 11'b101_0101_0101;
  localparam int INGRESS_OUT_W = INGRESS_IN_W + 5;

  // time buffer, four samples a word
  localparam int WORD_ADDR_W = 14;
  localparam int BUFFER_WORDS = 1024;
  localparam int BUFFER_ADDR_W = 10;
  localparam int SYMBOL_QUEUE_DEPTH = 8;
  localparam int BLOCK_QUEUE_DEPTH = 8;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  typedef struct packed {
    frame_cfg_t          cfg;
    logic [SYMBOL_W-1:0] symbol;
    word_addr_t          base;
    logic [15:0]         overflow_count;
    logic                last;
  } symbol_desc_t;

  typedef struct packed {
    frame_cfg_t          cfg;
    logic [SYMBOL_W-1:0] symbol;
    logic [ANT_W-1:0]    antenna;
    slot_t               slot;
    logic [15:0]         overflow_count;
    logic                last;
  } block_tag_t;

  // channel estimator
  localparam int DESPREAD_FRAC = 4;
  localparam int TAP_W = 21;
  localparam int LAYER_DATA_W = 24;
  localparam int LAYER_LOG2_MAX = 9;
  localparam int NOISE_FRAC = 8;
  localparam int CHAN_FRAMES = 8;
  localparam int PILOT_DELAY = 16;

  // two lanes, lane 0 with antennas 0 and 2, lane 1 with antennas 1 and 3
  localparam int CHEST_LANES = 2;

  // intervals and blocks
  localparam int INTERVALS_MAX = 50;
  localparam int INTERVAL_W = 6;
  localparam int BLOCK_LOG2_MIN = 6;
  localparam int BLOCK_LOG2_MAX = 10;
  localparam int LOG2_W = 4;
  localparam int QUARTER_W = 9;
  localparam int IFFT_SKIP = 1;
  localparam int LAYER_SKIP = 3;

  // end-value store: 24 head values, then the rest of the interval circling through 32
  localparam int END_HEAD = 24;
  localparam int END_TAIL = 32;
  localparam int END_SLOT = END_HEAD + END_TAIL;
  localparam int END_DEPTH = INTERVALS_MAX * END_SLOT;
  localparam int END_ADDR_W = 12;
  localparam int END_READS = 48;

  // bridge
  localparam int COEF_W = 48;
  localparam int BRIDGE_FRAC = 20;
  localparam int FRACTION_W = BRIDGE_FRAC + 1;
  localparam int STEPS_W = 9;
  localparam int RECIPROCAL_56 = 299593;
  localparam int RECIPROCAL_56_SHIFT = 24;

  // windows and noise
  localparam int WINDOW_TAPS = 1024;
  localparam int WINDOW_ADDR_W = 10;
  localparam int BLOCK_ENERGY_W = 56;
  localparam int ENERGY_W = 80;
  localparam int NOISE_WEIGHT_W = 28;
  localparam int DEFICIT_W = 17;
  localparam int DEFICIT_ENTRIES = 496;
  localparam int DEFICIT_INDEX_W = 9;
  localparam int WEIGHT_FRAC = 4;
  localparam int NOISE_SLOTS = 2 ** INTERVAL_W;
  localparam int NOISE_ADDR_W = INTERVAL_W + 1;

  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    tap_t im;
    tap_t re;
  } tap_iq_t;

  typedef struct packed {
    sc_t               first;
    sc_t               length;
    logic [LOG2_W-1:0] log2_size;
  } interval_t;

  // frame held by the estimator from its pilot to its report
  typedef struct packed {
    frame_cfg_t cfg;
    ring_addr_t base;
    logic       lost;
  } chest_frame_t;

  // block of one antenna and interval, as it travels through a lane
  typedef struct packed {
    logic                     frame;
    logic [ANT_W-1:0]         antenna;
    logic [INTERVAL_W-1:0]    slot;
    sc_t                      first;
    sc_t                      length;
    logic [LOG2_W-1:0]        log2_size;
    logic [QUARTER_W-1:0]     width;
    logic [QUARTER_W-1:0]     noise_low;
    logic [QUARTER_W-1:0]     noise_high;
    logic [WINDOW_ADDR_W-1:0] window_base;
    logic [2:0]               num_layers;
    logic [1:0]               bin_phase;
    ring_addr_t               base;
    logic                     lost;
    logic                     weighted;
  } chest_block_t;

  // stage s of an SDF transform with log2_max stages has delay 2^(log2_max-1-s)
  function automatic int stage_delay(input int log2_max, input int stage);
    return 2 ** (log2_max - 1 - stage);
  endfunction

  function automatic bit stage_rotates(input int log2_max, input int stage);
    return stage != 0 && (log2_max - stage) % 2 == 1;
  endfunction

  function automatic bit stage_twiddles(input int log2_max, input int stage);
    return stage_delay(log2_max, stage) >= 2 && (stage == 0 || stage_rotates(log2_max, stage));
  endfunction

  function automatic int fft_latency(input int log2_max, input int skip = 0);
    int latency;
    latency = 0;
    for (int stage = skip; stage < log2_max; stage++) begin
      latency += stage_delay(log2_max, stage) + 1;
      if (stage_twiddles(log2_max, stage)) begin
        latency += ANGLE_LATENCY + TWIDDLE_LATENCY;
      end
    end
    return latency;
  endfunction

  function automatic int count_ones(input logic [31:0] value);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) begin
      count += int'(value[i]);
    end
    return count;
  endfunction

  // reverse the low bits of a position
  function automatic logic [10:0] bit_reverse(input logic [10:0] value, input int bits);
    logic [10:0] result;
    result = '0;
    for (int i = 0; i < 11; i++) begin
      if (i < bits) begin
        result[bits-1-i] = value[i];
      end
    end
    return result;
  endfunction

endpackage
