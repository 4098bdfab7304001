package bnc_control_pkg;

  import bnc_pkg::*;

  // code table header fields needed by validation
  typedef struct packed {
    logic              valid;
    logic [4:0]        rows;
    logic [5:0]        columns;
    logic [LIFT_W-1:0] lift;
    logic [8:0]        nnz;
    logic [ITER_W-1:0] max_iter;
  } code_info_t;

  // job parameters read only when a decode is dispatched
  typedef struct packed {
    logic [1:0]     rv;
    logic           new_data;
    logic [E_W-1:0] e_len;
    addr_t          harq_in_addr;
    addr_t          harq_out_addr;
    addr_t          out_addr;
    logic [5:0]     out_beats;
    logic [8:0]     harq_beats;
  } job_param_t;

  // error status bits
  localparam int ERR_COMMIT_INVALID = 0;
  localparam int ERR_COMMIT_REFUSED = 1;
  localparam int ERR_JOB_OVERFLOW = 2;
  localparam int ERR_COMPL_UNDERFLOW = 3;
  localparam int ERR_ABORT_MISS = 4;
  localparam int ERR_CODE_WRITE_DROPPED = 5;
  localparam int ERR_CODE_REFUSED = 6;
  localparam int ERR_FRAME_DROP = 7;
  localparam int ERR_FRAME_CUT = 8;
  localparam int ERR_OVERFLOW = 9;
  localparam int ERR_CHANNEL_LOST = 10;
  localparam int ERR_FRAME_REFUSED = 11;
  localparam int ERR_BITS = 12;

  // interrupt status bits
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_FRAME_START = 2;
  localparam int IRQ_FRAME_END = 3;
  localparam int IRQ_BITS = 4;

  // code table command results
  typedef enum logic [3:0] {
    CODE_RESULT_OK      = 4'd0,
    CODE_RESULT_HEADER  = 4'd1,
    CODE_RESULT_COUNT   = 4'd2,
    CODE_RESULT_ORDER   = 4'd3,
    CODE_RESULT_RANGE   = 4'd4,
    CODE_RESULT_IN_USE  = 4'd5,
    CODE_RESULT_COMMAND = 4'd6
  } code_result_e;

  localparam logic [1:0] CODE_CMD_VALIDATE = 2'd1;
  localparam logic [1:0] CODE_CMD_INVALIDATE = 2'd2;

  // extra-pass sharing
  localparam int PASS_COST = 16;
  localparam int DEFICIT_W = 4;

  // release rule, in data-symbol slots of at least SLOT_CYCLES each
  localparam int SLOT_CYCLES = 2048;
  localparam int DETECT_FIXED = 3328;
  localparam int SLOTS_W = 5;

  localparam int NOISE_COUNT_W = 8;

  localparam int CODE_HEADER_STORED = 4;
  localparam int DESC_STORED = 13;

  localparam logic [CYCLE_W-1:0] WATCHDOG_RESET = 32'h0004_0000;
  localparam logic [CYCLE_W-1:0] LATENCY_RESET = 32'd33792;
  localparam logic [15:0] NOISE_FLOOR_RESET = 16'h0004;
  localparam logic [23:0] BUDGET_OFF = 24'hFF_FFFF;

  // job table states
  typedef enum logic [2:0] {
    PHASE_WAIT,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_DONE,
    PHASE_STOPPED
  } phase_e;

  typedef enum logic [1:0] {
    END_NONE,
    END_ABORT,
    END_WATCHDOG,
    END_INPUT
  } end_kind_e;

  // serial-number order of frame identifiers
  function automatic logic frame_newer(frame_id_t candidate, frame_id_t reference);
    frame_id_t difference;
    difference = candidate - reference;
    return difference != '0 && !difference[FRAME_ID_W-1];
  endfunction

  // job descriptor from the register words
  function automatic job_desc_t desc_from_words(logic [DESC_STORED-1:0][31:0] words);
    job_desc_t desc;
    desc.tag = words[0][15:0];
    desc.user = words[0][19:16];
    desc.frame_id = words[0][27:20];
    desc.modulation = modulation_e'(words[1][1:0]);
    desc.code = words[1][4:2];
    desc.rv = words[1][6:5];
    desc.new_data = words[1][7];
    desc.layer_mask = words[1][11:8];
    desc.last_range = words[1][13:12];
    desc.pass_weight = words[1][19:16];
    desc.max_passes = words[1][23:20];
    desc.num_cw = words[2][8:0];
    desc.e_len = words[2][31:16];
    for (int r = 0; r < NUM_RANGES; r++) begin
      desc.ranges[r].first = words[3+r][10:0];
      desc.ranges[r].last  = words[3+r][26:16];
    end
    desc.harq_in_addr = {words[8][7:0], words[7]};
    desc.harq_out_addr = {words[10][7:0], words[9]};
    desc.out_addr = {words[12][7:0], words[11]};
    return desc;
  endfunction

  // columns of one codeword, E / Qm
  function automatic logic [COLUMN_W-1:0] symbol_columns(logic [E_W-1:0] e_len,
                                                         modulation_e modulation);
    logic [31:0] third;
    case (modulation)
      MOD_QPSK:  return COLUMN_W'(e_len >> 1);
      MOD_QAM16: return COLUMN_W'(e_len >> 2);
      // E / 6 as (E / 2) x ceil(2^17 / 3) / 2^17, exact below 2^17
      MOD_QAM64: begin
        third = 32'(e_len >> 1) * 32'd43691;
        return COLUMN_W'(third >> 17);
      end
      default:   return COLUMN_W'(e_len >> 3);
    endcase
  endfunction

  // completion record as register words
  function automatic logic [COMPL_WORDS-1:0][31:0] compl_to_words(completion_t compl);
    logic [COMPL_WORDS-1:0][31:0] words;
    words = '0;
    words[0] = {compl.frame_id, compl.status, compl.user, compl.tag};
    words[1][8:0] = compl.num_cw;
    words[1][24:16] = compl.crc_pass;
    words[2][8:0] = compl.decode_fail;
    words[2][31:16] = compl.passes;
    words[3] = {compl.drop_count, compl.overflow_count};
    words[4][7:0] = compl.window_count;
    words[4][15:8] = compl.read_error_count;
    words[4][23:16] = compl.write_error_count;
    words[4][27:24] = compl.invalid_reason;
    words[4][28] = compl.harq_valid;
    words[4][29] = compl.data_valid;
    words[4][30] = compl.input_error;
    words[5] = compl.first_pass_time;
    words[6] = compl.done_time;
    words[7][15:0] = compl.extra_passes;
    words[7][23:16] = compl.slot_drop_count;
    return words;
  endfunction

endpackage
