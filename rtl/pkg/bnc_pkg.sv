package bnc_pkg;

  // array sizes
  localparam int NUM_ANT = 4;
  localparam int NUM_LAYERS = 4;
  localparam int ANT_W = 2;
  localparam int LAYER_W = 2;
  localparam int FFT_MAX = 2048;
  localparam int SC_MAX = 1600;
  localparam int SC_W = 11;
  localparam int SYMBOLS_MAX = 13;
  localparam int SYMBOL_W = 4;
  localparam int NUM_SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int SEQUENCE_W = 16;
  localparam int RING_ENTRIES = 3200;
  localparam int RING_W = 12;
  localparam int NUM_USERS = 16;
  localparam int USER_W = 4;
  localparam int NUM_JOBS = 32;
  localparam int JOB_W = 5;
  localparam int NUM_CW = 512;
  localparam int CW_W = 9;
  localparam int FRAME_ID_W = 8;
  localparam int FRAME_IDS = 2 ** FRAME_ID_W;
  localparam int NUM_RANGES = 4;
  localparam int NUM_ENGINES = 2;
  localparam int CYCLE_W = 32;

  // sample and channel formats
  localparam int SAMPLE_W = 16;
  localparam int CHAN_W = 16;
  localparam int NOISE_VAR_W = 32;

  // weight ring formats
  localparam int WEIGHT_W = 18;
  localparam int GAIN_W = 18;
  localparam int GAIN_FRAC = 16;
  localparam int NGAIN_W = 18;
  localparam int NGAIN_FRAC = 20;
  localparam int WEIGHT_EXP_W = 8;

  // soft values
  localparam int LLR_W = 6;
  localparam int APP_W = 8;
  localparam int QM_MAX = 8;
  localparam int COLUMN_W = 14;
  localparam int E_W = 16;
  localparam int NUM_CW_JOB_W = 9;
  localparam int SOFT_W = 8;
  localparam int SOFT_FRAC = 6;
  localparam int SOFT_VAR_W = 6;
  localparam int SOFT_VAR_FRAC = 5;
  localparam logic [SOFT_VAR_W-1:0] SOFT_VAR_ONE = SOFT_VAR_W'(1 << SOFT_VAR_FRAC);

  // llr memory
  localparam int LLR_PAGES = 512;
  localparam int PAGE_W = 9;
  localparam int PAGE_LLRS = 512;
  localparam int WORD_LLRS = 16;
  localparam int QUOTA_W = 10;

  // code table
  localparam int NUM_CODES = 8;
  localparam int CODE_W = 3;
  localparam int LIFT_MAX = 128;
  localparam int LIFT_W = 8;
  localparam int BG_ROWS_MAX = 16;
  localparam int BG_COLS_MAX = 40;
  localparam int BG_NNZ_MAX = 256;
  localparam int NCB_W = 13;
  localparam int ITER_W = 4;
  localparam int CRC_W = 24;

  // buses
  localparam int ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int BEATS_W = 9;

  // fixed latencies between units
  localparam int SYMBOL_RD_LATENCY = 4;
  localparam int CHAN_RD_LATENCY = 2;
  localparam int WEIGHT_RD_LATENCY = 4;
  localparam int SOFT_RD_LATENCY = 4;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [SC_W-1:0] sc_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SEQUENCE_W-1:0] sequence_t;
  typedef logic [RING_W-1:0] ring_addr_t;
  typedef logic [FRAME_ID_W-1:0] frame_id_t;
  typedef logic [USER_W-1:0] user_t;
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [CW_W-1:0] cw_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  typedef struct packed {
    sample_t im;
    sample_t re;
  } iq_t;

  typedef struct packed {
    logic signed [CHAN_W-1:0] im;
    logic signed [CHAN_W-1:0] re;
  } chan_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] im;
    logic signed [WEIGHT_W-1:0] re;
  } weight_t;

  typedef struct packed {
    logic signed [GAIN_W-1:0] im;
    logic signed [GAIN_W-1:0] re;
  } gain_t;

  typedef enum logic [1:0] {
    FFT_512  = 2'd0,
    FFT_1024 = 2'd1,
    FFT_2048 = 2'd2
  } fft_size_e;

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_QAM16  = 2'd1,
    MOD_QAM64  = 2'd2,
    MOD_QAM256 = 2'd3
  } modulation_e;

  // frame configuration, shadowed and committed by the host
  typedef struct packed {
    frame_id_t             frame_id;
    fft_size_e             fft_size;
    logic [9:0]            cp_len;
    logic [SYMBOL_W-1:0]   num_symbols;
    sc_t                   num_sc;
    logic [2:0]            num_layers;
    sc_t                   zc_length;
    sc_t                   zc_root;
    logic [9:0]            tap_window;
  } frame_cfg_t;

  // ingress events, broadcast
  typedef enum logic [2:0] {
    EVENT_FRAME_START   = 3'd0,
    EVENT_PILOT_DONE    = 3'd1,
    EVENT_SYMBOL_DONE   = 3'd2,
    EVENT_FRAME_END     = 3'd3,
    EVENT_FRAME_CUT     = 3'd4,
    EVENT_FRAME_DROP    = 3'd5,
    EVENT_FRAME_REFUSED = 3'd6
  } event_kind_e;

  typedef struct packed {
    logic                valid;
    event_kind_e         kind;
    frame_cfg_t          cfg;
    logic [SYMBOL_W-1:0] symbol;
    slot_t               slot;
    logic                overflow;
    logic [15:0]         overflow_count;
  } frame_event_t;

  // data-slot mark, ingress to detector
  typedef struct packed {
    logic      writing;
    sequence_t number;
  } slot_mark_t;

  // channel ring, estimator to gram
  typedef struct packed {
    logic       valid;
    frame_cfg_t cfg;
    ring_addr_t base;
    logic [NOISE_VAR_W-1:0] noise_var;
    logic       lost;
  } chan_frame_t;

  typedef chan_t [NUM_ANT-1:0][NUM_LAYERS-1:0] chan_entry_t;

  // weight ring, back substitution to detector
  typedef struct packed {
    logic signed [WEIGHT_EXP_W-1:0]          exponent;
    logic [NUM_LAYERS-1:0][NGAIN_W-1:0]      noise_gain;
    gain_t [NUM_LAYERS-1:0][NUM_LAYERS-1:0]  g;
    weight_t [NUM_LAYERS-1:0][NUM_ANT-1:0]   w;
  } weight_entry_t;

  typedef struct packed {
    logic       valid;
    frame_id_t  frame_id;
    ring_addr_t base;
    sc_t        written;
    logic       complete;
  } weight_progress_t;

  // job descriptor as written by the host
  typedef struct packed {
    sc_t last;
    sc_t first;
  } sc_range_t;

  typedef struct packed {
    logic [15:0]                  tag;
    user_t                        user;
    frame_id_t                    frame_id;
    modulation_e                  modulation;
    logic [CODE_W-1:0]            code;
    logic [1:0]                   rv;
    logic                         new_data;
    logic [NUM_LAYERS-1:0]        layer_mask;
    logic [1:0]                   last_range;
    logic [3:0]                   pass_weight;
    logic [3:0]                   max_passes;
    logic [NUM_CW_JOB_W-1:0]      num_cw;
    logic [E_W-1:0]               e_len;
    sc_range_t [NUM_RANGES-1:0]   ranges;
    addr_t                        harq_in_addr;
    addr_t                        harq_out_addr;
    addr_t                        out_addr;
  } job_desc_t;

  // admitted job as seen by the sweep
  typedef struct packed {
    logic                         valid;
    frame_id_t                    frame_id;
    user_t                        user;
    modulation_e                  modulation;
    logic [NUM_LAYERS-1:0]        layer_mask;
    logic [1:0]                   last_range;
    sc_range_t [NUM_RANGES-1:0]   ranges;
    cw_t                          cw_base;
    logic [NUM_CW_JOB_W-1:0]      num_cw;
    logic [COLUMN_W-1:0]          columns;
    logic [CODE_W-1:0]            code;
    logic [1:0]                   rv;
    logic                         stopped;
    logic                         release_due;
  } job_alloc_t;

  // detector to rate recovery, one resource element per lane
  typedef struct packed {
    logic                              rewritten;
    logic                              valid;
    cw_t                               cw;
    job_t                              job;
    logic                              extra;
    logic [3:0]                        bits;
    logic [COLUMN_W-1:0]               column;
    logic [COLUMN_W-1:0]               columns;
    logic                              last;
    logic [QM_MAX-1:0][LLR_W-1:0]      llr;
  } llr_lane_t;

  localparam int LLR_LANES = 2;

  typedef llr_lane_t [LLR_LANES-1:0] llr_beat_t;

  // rate recovery to scheduler
  typedef struct packed {
    logic rewritten;
    cw_t  cw;
    job_t job;
    logic extra;
    logic dropped;
    logic partial;
  } cw_ready_t;

  // scheduler to rate recovery and decoders
  typedef struct packed {
    cw_t                    cw;
    job_t                   job;
    user_t                  user;
    logic                   engine;
    logic [CODE_W-1:0]      code;
    logic [1:0]             rv;
    logic [E_W-1:0]         e_len;
    logic [3:0]             bits;
    logic [3:0]             pass;
    logic                   harq_combine;
    addr_t                  harq_in_addr;
    addr_t                  harq_out_addr;
    addr_t                  out_addr;
    logic                   publish;
  } decode_cmd_t;

  typedef struct packed {
    cw_t               cw;
    job_t              job;
    logic              engine;
    logic              crc_ok;
    logic              dropped;
    logic [ITER_W-1:0] iterations;
    logic              data_written;
    logic              harq_written;
    logic              extrinsic_sent;
  } decode_result_t;

  // decoder to remapper, one circulant column of extrinsic values
  typedef struct packed {
    cw_t                                 cw;
    job_t                                job;
    logic [5:0]                          column;
    logic                                last;
    logic [LIFT_MAX-1:0][APP_W-1:0]      extrinsic;
  } extrinsic_beat_t;

  // remapper to scheduler, one report per extrinsic stream taken
  typedef struct packed {
    cw_t  cw;
    job_t job;
    logic version;
    logic flipped;
  } publish_t;

  typedef enum logic [1:0] {
    SOFT_NONE      = 2'd0,
    SOFT_PUBLISHED = 2'd1,
    SOFT_ABORTED   = 2'd2
  } soft_state_e;

  typedef struct packed {
    soft_state_e state;
    logic        version;
  } cw_soft_t;

  // dma clients
  localparam int DMA_WRITERS = 3;
  localparam int DMA_WRITER_ENGINE0 = 0;
  localparam int DMA_WRITER_ENGINE1 = 1;
  localparam int DMA_WRITER_HARQ = 2;

  typedef struct packed {
    addr_t               addr;
    logic [BEATS_W-1:0]  beats;
    user_t               user;
    job_t                job;
  } dma_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } dma_wdata_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  error;
  } dma_rdata_t;

  typedef struct packed {
    job_t  job;
    user_t user;
    logic  is_read;
    logic [1:0] client;
    logic  error;
    logic  window;
  } dma_done_t;

  // per-user limits from the host
  typedef struct packed {
    logic                 enable;
    logic [QUOTA_W-1:0]   quota;
    addr_t                window_base;
    addr_t                window_limit;
    logic [23:0]          budget;
  } user_cfg_t;

  // code table write port
  typedef struct packed {
    logic        valid;
    logic [11:0] word;
    logic [31:0] data;
  } code_write_t;

  // completion status
  typedef enum logic [3:0] {
    STATUS_OK          = 4'd0,
    STATUS_DECODE_FAIL = 4'd1,
    STATUS_INVALID     = 4'd2,
    STATUS_LATE        = 4'd3,
    STATUS_INPUT_ERROR = 4'd4,
    STATUS_QUOTA       = 4'd5,
    STATUS_WINDOW      = 4'd6,
    STATUS_AXI_ERROR   = 4'd7,
    STATUS_WATCHDOG    = 4'd8,
    STATUS_ABORT       = 4'd9
  } status_e;

  typedef enum logic [3:0] {
    INVALID_NONE     = 4'd0,
    INVALID_USER     = 4'd1,
    INVALID_CODE     = 4'd2,
    INVALID_LAYERS   = 4'd3,
    INVALID_RANGES   = 4'd4,
    INVALID_OVERLAP  = 4'd5,
    INVALID_CAPACITY = 4'd6,
    INVALID_LENGTH   = 4'd7,
    INVALID_WINDOW   = 4'd8,
    INVALID_HARQ     = 4'd9,
    INVALID_PASSES   = 4'd10,
    INVALID_BUDGET   = 4'd11,
    INVALID_DUPLICATE = 4'd12,
    INVALID_COUNT    = 4'd13,
    INVALID_E_RANGE  = 4'd14,
    INVALID_GRID     = 4'd15
  } invalid_reason_e;

  typedef struct packed {
    logic [15:0]       tag;
    user_t             user;
    status_e           status;
    frame_id_t         frame_id;
    logic [8:0]        num_cw;
    logic [8:0]        crc_pass;
    logic [8:0]        decode_fail;
    logic [15:0]       passes;
    logic [15:0]       overflow_count;
    logic [15:0]       drop_count;
    logic [7:0]        window_count;
    logic [7:0]        read_error_count;
    logic [7:0]        write_error_count;
    invalid_reason_e   invalid_reason;
    logic              harq_valid;
    logic              data_valid;
    logic              input_error;
    cycle_t            first_pass_time;
    cycle_t            done_time;
    logic [15:0]       extra_passes;
    logic [7:0]        slot_drop_count;
  } completion_t;


  // host to scheduler, after validation
  typedef struct packed {
    job_desc_t       desc;
    logic [5:0]      out_beats;
    logic [8:0]      harq_beats;
    logic            late;
    logic            refused;
    invalid_reason_e reason;
  } host_job_t;

  // scheduler to detector, one extra pass
  typedef struct packed {
    cw_t        cw;
    job_t       job;
    logic [3:0] pass;
  } pass_cmd_t;

  typedef struct packed {
    frame_id_t           frame_id;
    logic [SYMBOL_W-1:0] symbol;
    slot_t               slot;
  } sweep_done_t;

  // soft store entry, zero prior is symbol 0 with variance SOFT_VAR_ONE
  typedef struct packed {
    logic [SOFT_VAR_W-1:0]    variance;
    logic signed [SOFT_W-1:0] im;
    logic signed [SOFT_W-1:0] re;
  } soft_value_t;

  localparam int DESC_WORDS = 16;
  localparam int COMPL_WORDS = 8;

  // register map, byte offsets
  localparam logic [15:0] REG_ID             = 16'h0000;
  localparam logic [15:0] REG_CTRL           = 16'h0004;
  localparam logic [15:0] REG_STATUS         = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS     = 16'h000C;
  localparam logic [15:0] REG_IRQ_ENABLE     = 16'h0010;
  localparam logic [15:0] REG_ERR_STATUS     = 16'h0014;
  localparam logic [15:0] REG_CYCLE          = 16'h0018;
  localparam logic [15:0] REG_FRAME_CFG0     = 16'h0020;
  localparam logic [15:0] REG_FRAME_CFG1     = 16'h0024;
  localparam logic [15:0] REG_FRAME_CFG2     = 16'h0028;
  localparam logic [15:0] REG_FRAME_CFG3     = 16'h002C;
  localparam logic [15:0] REG_FRAME_COMMIT   = 16'h0030;
  localparam logic [15:0] REG_FRAME_ARMED    = 16'h0034;
  localparam logic [15:0] REG_FRAME_CURRENT  = 16'h0038;
  localparam logic [15:0] REG_WATCHDOG       = 16'h0040;
  localparam logic [15:0] REG_LATENCY        = 16'h0044;
  localparam logic [15:0] REG_CRC_POLY       = 16'h0048;
  localparam logic [15:0] REG_JOB_ABORT      = 16'h004C;
  localparam logic [15:0] REG_COMPL_THRESH   = 16'h0050;
  localparam logic [15:0] REG_NOISE_FLOOR    = 16'h0054;
  localparam logic [15:0] REG_CODE_CTRL      = 16'h0058;
  localparam logic [15:0] REG_CODE_STATUS    = 16'h005C;
  localparam logic [15:0] REG_FRAME_DROPS    = 16'h0060;
  localparam logic [15:0] REG_OVERFLOWS      = 16'h0064;
  localparam logic [15:0] REG_NOISE_FRAME    = 16'h0068;
  localparam logic [15:0] REG_NOISE_VAR      = 16'h006C;
  localparam logic [15:0] REG_FRAME_REFUSALS = 16'h0074;
  localparam logic [15:0] REG_JOB_DESC       = 16'h0200;
  localparam logic [15:0] REG_JOB_PUSH       = 16'h0240;
  localparam logic [15:0] REG_JOB_LEVEL      = 16'h0244;
  localparam logic [15:0] REG_COMPL_ENTRY    = 16'h0300;
  localparam logic [15:0] REG_COMPL_POP      = 16'h0320;
  localparam logic [15:0] REG_COMPL_LEVEL    = 16'h0324;
  localparam logic [15:0] REG_USER_BASE      = 16'h0400;
  localparam logic [15:0] REG_USER_STRIDE    = 16'h0020;
  localparam logic [15:0] REG_USER_SLOT_DROPS = 16'h0600;
  localparam logic [15:0] REG_CODE_BASE      = 16'h4000;
  localparam logic [15:0] REG_CODE_STRIDE    = 16'h0800;
  localparam logic [15:0] REG_CODE_CIRCULANT = 16'h0400;

  localparam logic [31:0] BNC_ID = 32'h424E_4301;
  localparam logic [CRC_W-1:0] CRC_POLY_RESET = 24'h864CFB;
  localparam int JOB_QUEUE_DEPTH = 16;
  localparam int COMPL_RING_DEPTH = 32;

  function automatic logic [3:0] bits_per_symbol(modulation_e modulation);
    case (modulation)
      MOD_QPSK:  return 4'd2;
      MOD_QAM16: return 4'd4;
      MOD_QAM64: return 4'd6;
      default:   return 4'd8;
    endcase
  endfunction

  function automatic logic [SC_W:0] fft_points(fft_size_e size);
    case (size)
      FFT_512:  return 12'd512;
      FFT_1024: return 12'd1024;
      default:  return 12'd2048;
    endcase
  endfunction

endpackage
