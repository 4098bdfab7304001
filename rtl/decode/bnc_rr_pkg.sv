package bnc_rr_pkg;

  import bnc_pkg::*;

  // llr memory organization
  localparam int ROWS_MAX = QM_MAX;
  localparam int LLR_BANKS = 8;
  localparam int LLR_BANK_W = $clog2(LLR_BANKS);
  localparam int PAGE_WORDS = PAGE_LLRS / WORD_LLRS;
  localparam int PAGE_LINES = PAGE_WORDS / LLR_BANKS;
  localparam int LINE_W = $clog2(PAGE_LINES);
  localparam int BANK_DEPTH = LLR_PAGES * PAGE_LINES;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int WORD_W = WORD_LLRS * LLR_W;
  localparam int POSITION_W = $clog2(WORD_LLRS);

  // codeword geometry
  localparam int WORDS_W = COLUMN_W - POSITION_W + 1;
  localparam int GROUP_W = COLUMN_W - POSITION_W;
  localparam int CW_WORD_W = WORDS_W + 3;
  localparam int PAGE_COUNT_W = CW_WORD_W - 4;
  localparam int PAGE_TOTAL_W = PAGE_W + 1;

  // combine buffer
  localparam int NCB_MAX = BG_COLS_MAX * LIFT_MAX;
  localparam int ACC_W = 12;
  localparam int COMBINE_BANKS = 16;
  localparam int COMBINE_WORDS = NCB_MAX / WORD_LLRS;
  localparam int COMBINE_DEPTH = COMBINE_WORDS / COMBINE_BANKS;
  localparam int COMBINE_WORD_W = $clog2(COMBINE_WORDS);
  localparam int COMBINE_ADDR_W = $clog2(COMBINE_DEPTH);
  localparam int COMBINE_BANK_W = $clog2(COMBINE_BANKS);

  // write-combining contexts, one per job slot and one for the per-codeword pass
  localparam int CONTEXTS = NUM_JOBS + 1;
  localparam int CONTEXT_W = $clog2(CONTEXTS);
  localparam int EXTRA_CONTEXT = NUM_JOBS;

  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [WORD_W-1:0] llr_word_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [NCB_W-1:0] position_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef enum logic [1:0] {
    RECORD_GROUP,
    RECORD_DROPPED,
    RECORD_ABORT
  } record_kind_e;

  // one completed group of 16 columns, or a report or abort marker
  typedef struct packed {
    logic                     valid;
    record_kind_e             kind;
    job_t                     job;
    logic                     extra;
    user_t                    user;
    cw_t                      cw;
    logic [3:0]               bits;
    logic [COLUMN_W-1:0]      columns;
    logic [WORDS_W-1:0]       words;
    logic [PAGE_COUNT_W-1:0]  pages;
    logic [GROUP_W-1:0]       group;
    logic                     final_group;
    logic                     partial;
    logic                     rewritten;
    logic                     open;
    llr_word_t [ROWS_MAX-1:0] rows;
  } group_record_t;

  typedef group_record_t [LLR_LANES-1:0] beat_record_t;

  typedef struct packed {
    logic [5:0]            columns;
    logic [LIFT_W-1:0]     lift;
    logic [NCB_W-1:0]      ncb;
    logic [3:0][NCB_W-1:0] k0;
  } code_header_t;

  // pages of a rewritten codeword to be walked and freed
  typedef struct packed {
    cw_t        cw;
    job_t       job;
    user_t      user;
    logic [3:0] bits;
  } discard_cmd_t;

  // what the loader needs of a reported codeword
  typedef struct packed {
    job_t                job;
    page_t               head;
    logic [COLUMN_W-1:0] columns;
  } cw_entry_t;

  // byte range of a HARQ buffer, end exclusive
  typedef struct packed {
    logic            valid;
    addr_t           start;
    logic [ADDR_W:0] stop;
  } harq_range_t;

  function automatic context_t context_of(job_t job, logic extra);
    return extra ? context_t'(EXTRA_CONTEXT) : context_t'(job);
  endfunction

  function automatic logic [BEATS_W-1:0] harq_beats(logic [NCB_W-1:0] ncb);
    return BEATS_W'((ncb + NCB_W'(WORD_LLRS - 1)) >> POSITION_W);
  endfunction

  function automatic logic [ADDR_W:0] harq_stop(addr_t start, logic [NCB_W-1:0] ncb);
    return (ADDR_W + 1)'(start) + (ADDR_W + 1)'({harq_beats(ncb), 4'b0});
  endfunction

endpackage
