package bnc_detect_pkg;

  import bnc_pkg::*;

  localparam int SYM_W = 16;
  localparam int SYM_FRAC = 12;
  localparam int BIAS_W = 16;
  localparam int BIAS_FRAC = 15;
  localparam int NOISE_W = 18;

  typedef struct packed {
    logic                     valid;
    cw_t                      cw;
    job_t                     job;
    logic [3:0]               bits;
    logic [COLUMN_W-1:0]      column;
    logic [COLUMN_W-1:0]      columns;
    logic                     last;
    logic signed [SYM_W-1:0]  s_re;
    logic signed [SYM_W-1:0]  s_im;
    logic [BIAS_W-1:0]        bias;
    logic [NOISE_W-1:0]       noise;
  } det_lane_t;

  typedef det_lane_t [LLR_LANES-1:0] det_beat_t;

endpackage
