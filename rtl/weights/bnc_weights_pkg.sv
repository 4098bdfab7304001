package bnc_weights_pkg;

  import bnc_pkg::*;

  localparam int MANT_W = 24;
  localparam int EXP_W = 6;
  localparam int OFFDIAG = 6;

  typedef struct packed {
    logic signed [MANT_W-1:0] im;
    logic signed [MANT_W-1:0] re;
  } cplx_t;

  typedef struct packed {
    frame_id_t  frame_id;
    sc_t        sc;
    ring_addr_t entry;
    logic       first;
    logic       last;
  } weight_tag_t;

  // a12 a13 a14 a23 a24 a34
  typedef struct packed {
    weight_tag_t                                   tag;
    logic signed [EXP_W-1:0]                       exponent;
    logic [NUM_LAYERS-1:0][MANT_W-1:0]             diag;
    cplx_t [OFFDIAG-1:0]                           offdiag;
    cplx_t [NUM_LAYERS-1:0][NUM_ANT-1:0]           hh;
  } qr_in_t;

  typedef struct packed {
    weight_tag_t                                   tag;
    logic signed [EXP_W-1:0]                       exponent;
    logic [MANT_W-1:0]                             noise_var;
    cplx_t [NUM_ANT-1:0][NUM_LAYERS-1:0]           h;
  } h_pass_t;

  typedef struct packed {
    weight_tag_t                                   tag;
    logic signed [EXP_W-1:0]                       exponent;
    logic [NUM_LAYERS-1:0][MANT_W-1:0]             r_diag;
    cplx_t [OFFDIAG-1:0]                           r_offdiag;
    cplx_t [NUM_LAYERS-1:0][NUM_ANT-1:0]           z;
    logic                                          pivot_error;
  } qr_out_t;

endpackage
