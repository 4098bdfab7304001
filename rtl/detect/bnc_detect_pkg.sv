package bnc_detect_pkg;

  import bnc_pkg::*;

  // detector output formats
  localparam int SYM_W = 16;
  localparam int SYM_FRAC = 12;
  localparam int BIAS_W = 17;
  localparam int BIAS_FRAC = 16;
  localparam int NOISE_W = 24;
  localparam int NOISE_FRAC = 24;

  // owner map and codeword start records
  localparam int OWNER_W = CW_W + 1;
  localparam int OWNER_WORD_W = NUM_LAYERS * OWNER_W;
  localparam int START_W = SLOT_W + SYMBOL_W + SC_W + LAYER_W;

  typedef struct packed {
    logic                    rewritten;
    logic                    valid;
    cw_t                     cw;
    job_t                    job;
    logic                    extra;
    logic [3:0]              bits;
    logic [COLUMN_W-1:0]     column;
    logic [COLUMN_W-1:0]     columns;
    logic                    last;
    logic signed [SYM_W-1:0] s_re;
    logic signed [SYM_W-1:0] s_im;
    logic [BIAS_W-1:0]       bias;
    logic [NOISE_W-1:0]      noise;
  } det_lane_t;

  typedef det_lane_t [LLR_LANES-1:0] det_beat_t;

  // routing of one resource element, produced by the sweep sequencer
  typedef struct packed {
    logic                rewritten;
    logic                valid;
    cw_t                 cw;
    job_t                job;
    logic                extra;
    logic [3:0]          bits;
    logic [COLUMN_W-1:0] column;
    logic [COLUMN_W-1:0] columns;
    logic                last;
  } det_route_t;

  typedef struct packed {
    logic owned;
    cw_t  cw;
  } owner_t;

  typedef owner_t [NUM_LAYERS-1:0] owner_word_t;

  typedef struct packed {
    slot_t               slot;
    logic [SYMBOL_W-1:0] symbol;
    sc_t                 sc;
    logic [LAYER_W-1:0]  layer;
  } cw_start_t;

  // start record write, detector to remapper
  typedef struct packed {
    cw_t       cw;
    cw_start_t start;
  } cw_start_wr_t;

  // symbol that the sweep recorded for a ring slot
  typedef struct packed {
    frame_id_t           frame_id;
    logic [SYMBOL_W-1:0] symbol;
    sequence_t           number;
  } slot_record_t;

  // a ring read may go ahead only while its slot holds the expected symbol
  function automatic logic mark_holds(slot_mark_t mark, sequence_t number);
    return !mark.writing && mark.number == number;
  endfunction

endpackage
