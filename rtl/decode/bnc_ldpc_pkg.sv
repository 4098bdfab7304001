package bnc_ldpc_pkg;

  import bnc_pkg::*;

  localparam int LANES = LIFT_MAX;
  localparam int COLUMN_ID_W = 6;
  localparam int ROW_ID_W = 4;
  localparam int ROWS_W = 5;
  localparam int SHIFT_W = 7;
  localparam int MAG_W = 7;
  localparam int POSITION_W = 6;
  localparam int INDEX_W = 8;
  localparam int CIRCULANTS_W = 9;
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int CONTEXTS = 2;
  localparam int TABLE_DEPTH = NUM_CODES * BG_NNZ_MAX;
  localparam int ENTRY_WORDS_W = 9;
  localparam int QUEUE_DEPTH = 64;
  localparam int QUEUE_W = 6;
  localparam int LAYER_DEPTH = 8;
  localparam int LAYER_CREDIT_W = 4;
  localparam int CHECK_ADDR_W = 1 + ROW_ID_W;

  localparam logic [MAG_W-1:0] MAG_MAX = 7'd127;
  localparam logic signed [APP_W-1:0] APP_MAX = 8'sd127;

  typedef logic signed [APP_W-1:0] app_t;
  typedef app_t [LANES-1:0] column_t;

  typedef struct packed {
    logic [ITER_W-1:0]       max_iterations;
    logic [CIRCULANTS_W-1:0] circulants;
    logic [LIFT_W-1:0]       lift;
    logic [COLUMN_ID_W-1:0]  columns;
    logic [ROWS_W-1:0]       rows;
  } code_header_t;

  typedef struct packed {
    logic [ROW_ID_W-1:0]    row;
    logic [COLUMN_ID_W-1:0] column;
    logic [SHIFT_W-1:0]     shift;
  } circulant_t;

  // one circulant on its way through the check-node pipeline
  typedef struct packed {
    logic                   context_id;
    logic                   first;
    logic                   last;
    logic                   iteration_end;
    logic                   void_entry;
    logic [ITER_W-1:0]      iteration;
    logic [ROW_ID_W-1:0]    row;
    logic [COLUMN_ID_W-1:0] column;
    logic [SHIFT_W-1:0]     shift;
    logic [POSITION_W-1:0]  position;
    logic [INDEX_W-1:0]     index;
  } issue_t;

  // compressed check-node state of one row, normalized magnitudes
  typedef struct packed {
    logic [LANES-1:0]                 sign_product;
    logic [LANES-1:0][POSITION_W-1:0] position;
    logic [LANES-1:0][MAG_W-1:0]      mag2;
    logic [LANES-1:0][MAG_W-1:0]      mag1;
  } check_state_t;

  typedef struct packed {
    logic [COLUMN_ID_W-1:0] column;
    logic [SHIFT_W-1:0]     shift;
    logic [POSITION_W-1:0]  position;
    logic [INDEX_W-1:0]     index;
    logic                   void_entry;
    logic [LANES-1:0]       hard;
    column_t                q;
  } queue_entry_t;

  typedef struct packed {
    logic                  context_id;
    logic [ROW_ID_W-1:0]   row;
    logic [POSITION_W-1:0] degree;
    logic [ITER_W-1:0]     iteration;
    logic                  iteration_end;
  } layer_t;

  function automatic app_t saturate(input logic signed [APP_W:0] value);
    if (value > (APP_W + 1)'(APP_MAX)) begin
      return APP_MAX;
    end else if (value < -(APP_W + 1)'(APP_MAX)) begin
      return -APP_MAX;
    end
    return app_t'(value);
  endfunction

  function automatic logic [LANES-1:0] lane_mask(input logic [LIFT_W-1:0] lift);
    logic [LANES-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = lane < int'(lift);
    end
    return mask;
  endfunction

endpackage
