package bnc_remap_pkg;

  import bnc_pkg::*;

  // extrinsic buffers, one base-matrix column per row
  localparam int BUFFERS = 4;
  localparam int BUFFER_W = 2;
  localparam int ROWS = BUFFERS * BG_COLS_MAX;
  localparam int ROW_W = $clog2(ROWS);
  localparam int ROW_BITS = LIFT_MAX * APP_W;

  // the walk reads a column in chunks of 16 positions
  localparam int CHUNK_LANES = 16;
  localparam int CHUNKS = LIFT_MAX / CHUNK_LANES;
  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int CHUNK_BITS = CHUNK_LANES * APP_W;

  localparam int BG_COL_W = 6;
  localparam int OFFSET_W = 7;
  localparam int DIVIDE_W = COLUMN_W;

  // output fifo, the walker holds a credit for every entry
  localparam int OUT_DEPTH = 16;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);

  // soft value arithmetic
  localparam int G_W = 8;
  localparam int G_ONE = 64;
  localparam int EXP_FRAC = 18;
  localparam int EXP_W = 23;
  localparam int EXP2_W = 27;
  localparam int MEAN_W = 17;

  typedef logic signed [APP_W-1:0] extrinsic_t;
  typedef logic signed [G_W-1:0] g_t;

  typedef struct packed {
    logic [LIFT_W-1:0]     lift;
    logic [BG_COL_W-1:0]   columns;
    logic [3:0][NCB_W-1:0] k0;
  } remap_code_t;

  // circular-buffer position as base-matrix column and offset in it
  typedef struct packed {
    logic [BG_COL_W-1:0] column;
    logic [OFFSET_W-1:0] offset;
  } cb_position_t;

  typedef struct packed {
    logic [BUFFER_W-1:0]        buffer;
    cw_t                        cw;
    job_t                       job;
    logic [3:0]                 bits;
    logic [COLUMN_W-1:0]        columns;
    logic [BG_COL_W-1:0]        nb;
    logic [LIFT_W-1:0]          lift;
    cb_position_t [QM_MAX-1:0]  start;
    slot_t                      slot;
    sc_t                        sc;
    logic [LAYER_W-1:0]         layer;
    logic [1:0]                 range;
    logic [1:0]                 last_range;
    logic [NUM_LAYERS-1:0]      layer_mask;
    sc_range_t [NUM_RANGES-1:0] ranges;
  } remap_stream_t;

  // one resource element on its way to the soft store
  typedef struct packed {
    logic               first;
    logic               last;
    cw_t                cw;
    job_t               job;
    slot_t              slot;
    sc_t                sc;
    logic [LAYER_W-1:0] layer;
  } remap_tag_t;

endpackage
