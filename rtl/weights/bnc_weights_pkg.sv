package bnc_weights_pkg;

  import bnc_pkg::*;

  // normalized datapath, Q3.21
  localparam int MANT_W = 24;
  localparam int MANT_FRAC = 21;
  localparam int EXP_W = 6;
  localparam int OFFDIAG = 6;
  localparam int NOISE_VAR_FRAC = 8;
  localparam int GRAM_W = 2 * CHAN_W + 3;
  localparam int DIAG_RAW_W = 2 * CHAN_W + 2;

  // rotation coefficients, Q1.22
  localparam int COEF_W = 24;
  localparam int COEF_FRAC = 22;

  // cordic cores
  localparam int CORDIC_ITER = 24;
  localparam int CORDIC_W = 30;
  localparam int CORDIC_GUARD = 4;
  localparam int ANGLE_W = 26;
  localparam int KINV_FRAC = 24;
  localparam logic [KINV_FRAC:0] CORDIC_KINV = 25'd10188014;
  localparam logic signed [COEF_W-1:0] CORDIC_KINV_COEF = 24'sd2547003;
  localparam int CORDIC_LAT_COMP = 1 + CORDIC_ITER + 2;
  localparam int CORDIC_LAT_PLAIN = 1 + CORDIC_ITER + 1;

  // rotation sub-unit and row multiplier latencies, in ticks
  localparam int QR_LMAG = 2 * CORDIC_LAT_COMP + 1;
  localparam int QR_LCS = 3 * CORDIC_LAT_COMP + CORDIC_LAT_PLAIN + 1;
  localparam int QR_LMUL = 3;

  // qr schedule, period of 8 ticks, load tick of each rotation's sub-unit input
  localparam int QR_PERIOD = 8;
  localparam int QR_SLOTS = 64;
  localparam int QR_SLOT_W = 6;
  localparam int QR_ROTATIONS = 6;
  localparam int QR_ENTRY_WRITE = 1;
  localparam int QR_CHAIN = QR_LCS + QR_LMUL + 3;
  localparam int QR_S1 = 2;
  localparam int QR_S2 = QR_S1 + QR_LMAG + 1 + 2;
  localparam int QR_S3 = QR_S2 + QR_LMAG + 1 + 2;
  localparam int QR_S4 = QR_S2 + QR_CHAIN + 1;
  localparam int QR_S5 = QR_S3 + QR_CHAIN;
  localparam int QR_S6 = QR_S5 + QR_CHAIN + 3;
  localparam int QR_PIVOT_DELAY2 = QR_S2 - QR_S1 - QR_LMAG - 1;
  localparam int QR_PIVOT_DELAY3 = QR_S3 - QR_S2 - QR_LMAG - 1;
  localparam int QR_PIVOT_DELAY5 = QR_S5 - QR_S4 - QR_LMAG - 1;
  localparam int QR_WRITE6 = QR_S6 + QR_LCS + QR_LMUL + 1;

  localparam int PIVOT_IM_BOUND = 64;

  // back substitution, solution and partial sums with 18 fraction bits
  localparam int X_W = 28;
  localparam int X_FRAC = 18;
  localparam int P_W = 32;
  localparam int RECIP_W = 18;
  localparam int RECIP_SHIFT_W = 6;
  localparam int NORM_W = 36;
  localparam int NORM_FRAC = 20;

  typedef struct packed {
    logic signed [MANT_W-1:0] im;
    logic signed [MANT_W-1:0] re;
  } cplx_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } coef_t;

  typedef struct packed {
    frame_id_t frame_id;
    sc_t       sc;
    logic      first;
    logic      last;
  } weight_tag_t;

  // a12 a13 a14 a23 a24 a34
  typedef struct packed {
    weight_tag_t                         tag;
    logic signed [EXP_W-1:0]             exponent;
    logic [NUM_LAYERS-1:0][MANT_W-1:0]   diag;
    cplx_t [OFFDIAG-1:0]                 offdiag;
    cplx_t [NUM_LAYERS-1:0][NUM_ANT-1:0] hh;
  } qr_in_t;

  typedef struct packed {
    weight_tag_t                         tag;
    logic signed [EXP_W-1:0]             exponent;
    logic [MANT_W-1:0]                   noise_var;
    cplx_t [NUM_ANT-1:0][NUM_LAYERS-1:0] h;
  } h_pass_t;

  // z rows follow the rows of r, columns are receive antennas
  typedef struct packed {
    weight_tag_t                         tag;
    logic signed [EXP_W-1:0]             exponent;
    logic [NUM_LAYERS-1:0][MANT_W-1:0]   r_diag;
    cplx_t [OFFDIAG-1:0]                 r_offdiag;
    cplx_t [NUM_LAYERS-1:0][NUM_ANT-1:0] z;
    logic                                pivot_error;
  } qr_out_t;

  typedef struct packed {
    logic signed [X_W-1:0] im;
    logic signed [X_W-1:0] re;
  } x_t;

  typedef struct packed {
    logic signed [P_W-1:0] im;
    logic signed [P_W-1:0] re;
  } partial_t;

  // one row of a and h^h as held between rotations
  typedef struct packed {
    cplx_t [NUM_ANT-1:0]    b;
    cplx_t [NUM_LAYERS-1:0] a;
  } qr_row_t;

  function automatic int offdiag_index(logic [1:0] row, logic [1:0] column);
    case ({
      row, column
    })
      4'b0001: return 0;
      4'b0010: return 1;
      4'b0011: return 2;
      4'b0110: return 3;
      4'b0111: return 4;
      default: return 5;
    endcase
  endfunction

  function automatic logic signed [MANT_W-1:0] saturate_negate(logic signed [MANT_W-1:0] value);
    if (value == {1'b1, {(MANT_W - 1) {1'b0}}}) begin
      return {1'b0, {(MANT_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic cplx_t conjugate(cplx_t value);
    cplx_t result;
    result.re = value.re;
    result.im = saturate_negate(value.im);
    return result;
  endfunction

endpackage
