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
  localparam int LAYER_LOG2_MAX = 9;
  localparam int LAYER_DATA_W = 24;
  localparam int LAYER_POINTS_MAX = 512;
  localparam int NOISE_FRAC = 8;
  localparam int CHAN_FRAMES = 8;

  localparam int PILOT_DELAY = 16;

  typedef logic signed [TAP_W-1:0] tap_t;

  localparam int WINDOW_DEPTH = 512;
  localparam int WINDOW_ADDR_W = 9;
  localparam int NOISE_W = 56;

  typedef struct packed {
    frame_cfg_t       cfg;
    logic [ANT_W-1:0] antenna;
  } pilot_tag_t;

  typedef struct packed {
    frame_cfg_t       cfg;
    logic [ANT_W-1:0] antenna;
    ring_addr_t       base;
    logic             lost;
  } layer_tag_t;

  // window start ahead of l N / 4
  function automatic logic [9:0] window_lead(input logic [9:0] tap_window);
    return tap_window >> 3;
  endfunction

  typedef struct packed {
    tap_t im;
    tap_t re;
  } tap_iq_t;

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
