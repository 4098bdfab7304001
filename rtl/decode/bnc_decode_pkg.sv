package bnc_decode_pkg;

  import bnc_pkg::*;

  localparam int COL_W = 6;

  typedef struct packed {
    decode_cmd_t                        cmd;
    logic                               drop;
    logic                               first;
    logic                               last;
    logic [COL_W-1:0]                   column;
    logic [LIFT_MAX-1:0][APP_W-1:0]     app;
  } load_beat_t;

  typedef struct packed {
    decode_cmd_t             cmd;
    logic                    last;
    logic [AXI_DATA_W-1:0]   data;
  } writeback_beat_t;

  typedef struct packed {
    cw_t  cw;
    job_t job;
    logic engine;
  } engine_done_t;

endpackage
