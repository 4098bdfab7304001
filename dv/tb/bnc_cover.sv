module bnc_cover (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [ 3:0]       i_ant_tvalid,
    input logic [ 3:0][31:0] i_ant_tdata,
    input logic [ 3:0]       i_ant_tuser,
    input logic [ 3:0]       o_ant_tready,
    input logic              i_s_axil_awvalid,
    input logic              o_s_axil_awready,
    input logic [15:0]       i_s_axil_awaddr,
    input logic [31:0]       i_s_axil_wdata,
    input logic              o_s_axil_bvalid,
    input logic              i_s_axil_bready,
    input logic [ 1:0]       o_s_axil_bresp,
    input logic              i_s_axil_arvalid,
    input logic              o_s_axil_arready,
    input logic [15:0]       i_s_axil_araddr,
    input logic              o_s_axil_rvalid,
    input logic              i_s_axil_rready,
    input logic [31:0]       o_s_axil_rdata,
    input logic [ 1:0]       o_s_axil_rresp,
    input logic              o_m_axi_awvalid,
    input logic              i_m_axi_awready,
    input logic [ 3:0]       o_m_axi_awid,
    input logic [39:0]       o_m_axi_awaddr,
    input logic [ 7:0]       o_m_axi_awlen,
    input logic              o_m_axi_wvalid,
    input logic              i_m_axi_wready,
    input logic              i_m_axi_bvalid,
    input logic              o_m_axi_bready,
    input logic [ 3:0]       i_m_axi_bid,
    input logic [ 1:0]       i_m_axi_bresp,
    input logic              o_m_axi_arvalid,
    input logic              i_m_axi_arready,
    input logic [ 3:0]       o_m_axi_arid,
    input logic [39:0]       o_m_axi_araddr,
    input logic              i_m_axi_rvalid,
    input logic              o_m_axi_rready,
    input logic [ 1:0]       i_m_axi_rresp,
    input logic              i_m_axi_rlast,
    input logic              o_irq_completion,
    input logic              o_irq_error,
    input logic              o_irq_frame
);

  localparam int unsigned ANTENNAS = 4;
  localparam int unsigned STREAMS = 16;
  localparam int unsigned STREAM_BURSTS = 8;
  localparam int unsigned SAMPLE_CYCLES = 4;
  localparam int unsigned DESC_WORDS = 13;
  localparam int unsigned RECORD_WORDS = 8;
  localparam int unsigned CODE_ENTRIES = 8;
  localparam int unsigned USERS_MAX = 16;
  localparam logic [39:0] PAGE_MASK = 40'hFFF;
  localparam logic [39:0] BEAT_BYTES = 40'd16;

  // register map
  localparam logic [15:0] CTRL = 16'h0004;
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] ERR_STATUS = 16'h0014;
  localparam logic [15:0] FRAME_CFG0 = 16'h0020;
  localparam logic [15:0] FRAME_CFG1 = 16'h0024;
  localparam logic [15:0] FRAME_CFG2 = 16'h0028;
  localparam logic [15:0] FRAME_CFG3 = 16'h002C;
  localparam logic [15:0] FRAME_COMMIT = 16'h0030;
  localparam logic [15:0] JOB_ABORT = 16'h004C;
  localparam logic [15:0] JOB_DESC0 = 16'h0200;
  localparam logic [15:0] JOB_PUSH = 16'h0240;
  localparam logic [15:0] JOB_LEVEL = 16'h0244;
  localparam logic [15:0] COMPL_ENTRY0 = 16'h0300;
  localparam logic [15:0] COMPL_POP = 16'h0320;
  localparam logic [15:0] COMPL_LEVEL = 16'h0324;
  localparam logic [15:0] CODE_BASE = 16'h4000;
  localparam logic [15:0] CODE_STRIDE = 16'h0800;
  localparam logic [15:0] WORD_MASK = 16'hFFFC;

  localparam int unsigned STATUS_JOB_FULL = 2;
  localparam int unsigned STATUS_COMPL_FULL = 5;
  localparam int unsigned STATUS_RECORDS_FULL = 6;
  localparam int unsigned ERR_BITS = 12;
  localparam int unsigned JOB_LEVEL_FULL = 16;
  localparam int unsigned COMPL_LEVEL_FULL = 32;

  // completion status codes
  localparam int unsigned ST_INVALID = 2;
  localparam int unsigned ST_LATE = 3;
  localparam int unsigned ST_WATCHDOG = 8;

  typedef enum int unsigned {
    STAGE_BEFORE_FRAME,
    STAGE_DURING_SYMBOLS,
    STAGE_AFTER_SYMBOLS,
    STAGE_AFTER_DATA,
    STAGE_AFTER_COMPLETION,
    STAGE_NO_JOB
  } stage_e;

  typedef enum int unsigned {
    FLAG_INPUT_ERROR,
    FLAG_OVERFLOW_COUNT,
    FLAG_DROP_COUNT,
    FLAG_WINDOW_COUNT,
    FLAG_READ_ERROR,
    FLAG_WRITE_ERROR,
    FLAG_HARQ_INVALID,
    FLAG_DATA_INVALID,
    FLAG_PARTIAL_DECODE
  } flag_e;

  typedef enum int unsigned {
    AXI_DATA_WRITE_ERROR,
    AXI_HARQ_WRITE_ERROR,
    AXI_HARQ_READ_ERROR
  } axi_error_e;

  typedef enum int unsigned {
    EDGE_LOWER_GUARD,
    EDGE_UPPER_GUARD,
    EDGE_ACROSS_DC
  } edge_e;

  typedef struct packed {
    logic [7:0]  frame_id;
    logic [1:0]  fft_size;
    logic [9:0]  cp_len;
    logic [3:0]  symbols;
    logic [10:0] subcarriers;
    logic [2:0]  layers;
  } frame_cfg_t;

  typedef struct {
    logic [DESC_WORDS-1:0][31:0] words;
    bit                          started;
    bit                          ended;
    bit                          data_written;
    bit                          harq_read;
    bit                          completed;
    int unsigned                 subcarriers;
    longint unsigned             start_cycle;
    longint unsigned             end_cycle;
  } job_t;

  // CYCLE as the block counts it, for DONE_TIME
  longint unsigned                          cycle;
  logic                                     rst_n_r;
  bit                                       released;

  // host-side state rebuilt from the register traffic
  logic            [  DESC_WORDS-1:0][31:0] desc;
  logic            [             3:0][31:0] pending;
  frame_cfg_t                               armed;
  bit                                       armed_valid;
  logic            [CODE_ENTRIES-1:0][31:0] code_header;
  job_t                                     jobs                 [int unsigned];
  int unsigned                              admitted_users       [int unsigned];
  logic            [            15:0]       read_address;
  logic            [RECORD_WORDS-1:0][31:0] record;
  int unsigned                              record_next;
  int unsigned                              completions_seen;

  // current and previous frame on the antennas
  bit                                       enable;
  bit                                       frame_open;
  frame_cfg_t                               frame;
  longint unsigned                          frame_samples;
  longint unsigned                          frame_total;
  logic            [    ANTENNAS-1:0]       frame_nonzero;
  bit                                       last_valid;
  frame_cfg_t                               last_frame;
  longint unsigned                          last_end_cycle;

  // memory port
  int unsigned                              writes_open          [STREAMS];
  int unsigned                              reads_open;
  logic            [            39:0]       split_next           [STREAMS];
  bit                                       split_pending        [STREAMS];
  int unsigned                              sample_recent;

  // host port
  bit                                       host_read_open;
  bit                                       host_write_open;
  bit                                       host_busy;

  // one-cycle events for the cover properties below
  logic                                     ev_input_overflow;
  logic                                     ev_frame_dropped;
  logic                                     ev_frame_cut;
  logic                                     ev_fft_down;
  logic                                     ev_fft_up;
  logic                                     ev_dead_antenna;
  logic                                     ev_commit_invalid;
  logic                                     ev_commit_replaced;
  logic                                     ev_job_queue_full;
  logic                                     ev_compl_ring_full;
  logic                                     ev_compl_ring_empty;
  logic                                     ev_records_full;
  logic                                     ev_write_limit;
  logic                                     ev_read_limit;
  logic                                     ev_split_4k;
  logic                                     ev_reset_bursts_open;
  logic                                     ev_reset_samples;
  logic                                     ev_reset_host_busy;
  logic                                     ev_reset_jobs_open;

  // sampled values of the covergroups
  frame_cfg_t                               cv_frame;
  int unsigned                              cv_modulation;
  int unsigned                              cv_layers;
  int unsigned                              cv_ranges;
  int unsigned                              cv_extra;
  int unsigned                              cv_retx;
  int unsigned                              cv_status;
  int unsigned                              cv_reason;
  flag_e                                    cv_flag;
  int unsigned                              cv_users;
  stage_e                                   cv_stage;
  axi_error_e                               cv_axi;
  int unsigned                              cv_err_bit;
  edge_e                                    cv_edge;

  covergroup cg_frame;
    cp_size: coverpoint cv_frame.fft_size {bins n512 = {0}; bins n1024 = {1}; bins n2048 = {2};}
    cp_layers: coverpoint cv_frame.layers {
      bins l1 = {1}; bins l2 = {2}; bins l3 = {3}; bins l4 = {4};
    }
    cp_symbols: coverpoint cv_frame.symbols {
      bins d1 = {1}; bins d2_12 = {[2 : 12]}; bins d13 = {13};
    }
    x_size_layers: cross cp_size, cp_layers;
  endgroup

  covergroup cg_job;
    cp_modulation: coverpoint cv_modulation {
      bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3};
    }
    cp_layers: coverpoint cv_layers {bins l1 = {1}; bins l2 = {2}; bins l3 = {3}; bins l4 = {4};}
    cp_ranges: coverpoint cv_ranges {bins r1 = {1}; bins r2 = {2}; bins r3 = {3}; bins r4 = {4};}
    cp_extra_passes: coverpoint cv_extra {
      bins first_only = {0}; bins one = {1}; bins several = {[2 : $]};
    }
  endgroup

  covergroup cg_harq;
    cp_transmission: coverpoint cv_retx {
      bins new_data = {4};
      bins combined_rv0 = {0};
      bins combined_rv1 = {1};
      bins combined_rv2 = {2};
      bins combined_rv3 = {3};
    }
  endgroup

  covergroup cg_status;
    cp_status: coverpoint cv_status {
      bins ok = {0};
      bins decode_fail = {1};
      bins invalid = {2};
      bins late = {3};
      bins input_error = {4};
      bins quota = {5};
      bins window = {6};
      bins axi_error = {7};
      bins watchdog = {8};
      bins abort = {9};
    }
  endgroup

  covergroup cg_reason;
    cp_reason: coverpoint cv_reason {
      bins user = {1};
      bins code = {2};
      bins layers = {3};
      bins ranges = {4};
      bins overlap = {5};
      bins capacity = {6};
      bins length = {7};
      bins window = {8};
      bins harq = {9};
      bins passes = {10};
      bins budget = {11};
      bins duplicate = {12};
      bins count = {13};
      bins e_range = {14};
      bins grid = {15};
    }
  endgroup

  covergroup cg_flag;
    cp_flag: coverpoint cv_flag {
      bins input_error = {FLAG_INPUT_ERROR};
      bins overflow_count = {FLAG_OVERFLOW_COUNT};
      bins drop_count = {FLAG_DROP_COUNT};
      bins window_count = {FLAG_WINDOW_COUNT};
      bins read_error = {FLAG_READ_ERROR};
      bins write_error = {FLAG_WRITE_ERROR};
      bins harq_invalid = {FLAG_HARQ_INVALID};
      bins data_invalid = {FLAG_DATA_INVALID};
      bins partial_decode = {FLAG_PARTIAL_DECODE};
    }
  endgroup

  covergroup cg_users;
    cp_users: coverpoint cv_users {
      bins one = {1};
      bins two_to_four = {[2 : 4]};
      bins five_to_fifteen = {[5 : 15]};
      bins sixteen = {16};
    }
  endgroup

  covergroup cg_abort;
    cp_stage: coverpoint cv_stage {
      bins before_frame = {STAGE_BEFORE_FRAME};
      bins during_symbols = {STAGE_DURING_SYMBOLS};
      bins after_symbols = {STAGE_AFTER_SYMBOLS};
      bins after_data = {STAGE_AFTER_DATA};
      bins after_completion = {STAGE_AFTER_COMPLETION};
      bins no_job = {STAGE_NO_JOB};
    }
  endgroup

  covergroup cg_watchdog;
    cp_stage: coverpoint cv_stage {
      bins before_frame = {STAGE_BEFORE_FRAME};
      bins during_symbols = {STAGE_DURING_SYMBOLS};
      bins after_symbols = {STAGE_AFTER_SYMBOLS};
    }
  endgroup

  covergroup cg_axi_error;
    cp_kind: coverpoint cv_axi {
      bins data_write = {AXI_DATA_WRITE_ERROR};
      bins harq_write = {AXI_HARQ_WRITE_ERROR};
      bins harq_read = {AXI_HARQ_READ_ERROR};
    }
  endgroup

  covergroup cg_err_status;
    cp_bit: coverpoint cv_err_bit {
      bins commit_invalid = {0};
      bins commit_refused = {1};
      bins job_overflow = {2};
      bins compl_underflow = {3};
      bins abort_miss = {4};
      bins code_write_dropped = {5};
      bins code_refused = {6};
      bins frame_drop = {7};
      bins frame_cut = {8};
      bins overflow = {9};
      bins channel_lost = {10};
      bins frame_refused = {11};
    }
  endgroup

  covergroup cg_allocation;
    cp_edge: coverpoint cv_edge {
      bins lower_guard = {EDGE_LOWER_GUARD};
      bins upper_guard = {EDGE_UPPER_GUARD};
      bins across_dc = {EDGE_ACROSS_DC};
    }
  endgroup

  cg_frame      u_cg_frame = new;
  cg_job        u_cg_job = new;
  cg_harq       u_cg_harq = new;
  cg_status     u_cg_status = new;
  cg_reason     u_cg_reason = new;
  cg_flag       u_cg_flag = new;
  cg_users      u_cg_users = new;
  cg_abort      u_cg_abort = new;
  cg_watchdog   u_cg_watchdog = new;
  cg_axi_error  u_cg_axi_error = new;
  cg_err_status u_cg_err_status = new;
  cg_allocation u_cg_allocation = new;

  function automatic int unsigned fft_points(input logic [1:0] fft_size);
    return 512 << fft_size;
  endfunction

  function automatic frame_cfg_t decode_cfg(input logic [3:0][31:0] words);
    frame_cfg_t cfg;
    cfg.frame_id    = words[0][7:0];
    cfg.fft_size    = words[0][9:8];
    cfg.cp_len      = words[0][25:16];
    cfg.symbols     = words[1][3:0];
    cfg.subcarriers = words[1][18:8];
    cfg.layers      = words[1][26:24];
    return cfg;
  endfunction

  // the commit rules of the frame configuration, written again from the register map
  function automatic bit cfg_valid(input logic [3:0][31:0] words);
    frame_cfg_t  cfg;
    int unsigned points;
    int unsigned zc_length;
    int unsigned zc_root;
    int unsigned window;
    cfg = decode_cfg(words);
    if (cfg.fft_size > 2) return 0;
    points    = fft_points(cfg.fft_size);
    zc_length = int'(words[2][10:0]);
    zc_root   = int'(words[2][26:16]);
    window    = int'(words[3][9:0]);
    if (cfg.cp_len < points / 32 || cfg.cp_len > points / 4) return 0;
    if (cfg.symbols < 1 || cfg.symbols > 13) return 0;
    if (cfg.subcarriers % 64 != 0 || cfg.subcarriers < 64 || cfg.subcarriers > 1600) return 0;
    if (cfg.subcarriers > points - points / 8) return 0;
    if (cfg.layers < 1 || cfg.layers > 4) return 0;
    if (zc_length < 2 || zc_root < 1 || zc_root >= zc_length) return 0;
    if (window < 1 || window > 7 * points / 32) return 0;
    return 1;
  endfunction

  function automatic longint unsigned frame_samples_total(input frame_cfg_t cfg);
    return longint'(cfg.symbols + 1) * longint'(fft_points(cfg.fft_size) + cfg.cp_len);
  endfunction

  // buffer sizes from the code table header as last written
  function automatic longint unsigned output_bytes(input logic [DESC_WORDS-1:0][31:0] words);
    logic        [31:0] header;
    int unsigned        info_bits;
    header    = code_header[words[1][4:2]];
    info_bits = (int'(header[13:8]) - int'(header[4:0])) * int'(header[23:16]);
    return longint'(words[2][8:0]) * longint'((info_bits + 127) / 128) * 16;
  endfunction

  function automatic longint unsigned harq_bytes(input logic [DESC_WORDS-1:0][31:0] words);
    logic        [31:0] header;
    int unsigned        buffer_bits;
    header      = code_header[words[1][4:2]];
    buffer_bits = int'(header[13:8]) * int'(header[23:16]);
    return longint'(words[2][8:0]) * longint'((buffer_bits + 15) / 16) * 16;
  endfunction

  function automatic bit inside_span(input logic [39:0] address, input logic [39:0] base,
                                     input longint unsigned bytes);
    return address >= base && longint'(address - base) < bytes;
  endfunction

  function automatic stage_e job_stage(input job_t job, input longint unsigned at);
    if (!job.started || at < job.start_cycle) return STAGE_BEFORE_FRAME;
    if (!job.ended || at < job.end_cycle) return STAGE_DURING_SYMBOLS;
    return STAGE_AFTER_SYMBOLS;
  endfunction

  task automatic sample_completion();
    int unsigned        tag;
    int unsigned        status;
    int unsigned        frame_id;
    int unsigned        passes;
    job_t               job;
    logic        [31:0] words1;
    logic        [10:0] first;
    logic        [10:0] last;
    int unsigned        subcarriers;
    bit                 admitted;

    tag      = int'(record[0][15:0]);
    status   = int'(record[0][23:20]);
    frame_id = int'(record[0][31:24]);
    passes   = int'(record[2][31:16]);
    admitted = status != ST_INVALID && status != ST_LATE;
    completions_seen++;

    cv_status = status;
    u_cg_status.sample();
    if (status == ST_INVALID) begin
      cv_reason = int'(record[4][27:24]);
      u_cg_reason.sample();
    end

    // error flags and counts
    if (record[4][30]) begin
      cv_flag = FLAG_INPUT_ERROR;
      u_cg_flag.sample();
    end
    if (record[3][15:0] != 0) begin
      cv_flag = FLAG_OVERFLOW_COUNT;
      u_cg_flag.sample();
    end
    if (record[3][31:16] != 0) begin
      cv_flag = FLAG_DROP_COUNT;
      u_cg_flag.sample();
    end
    if (record[4][7:0] != 0) begin
      cv_flag = FLAG_WINDOW_COUNT;
      u_cg_flag.sample();
    end
    if (record[4][15:8] != 0) begin
      cv_flag = FLAG_READ_ERROR;
      u_cg_flag.sample();
    end
    if (record[4][23:16] != 0) begin
      cv_flag = FLAG_WRITE_ERROR;
      u_cg_flag.sample();
    end
    if (admitted && !record[4][28]) begin
      cv_flag = FLAG_HARQ_INVALID;
      u_cg_flag.sample();
    end
    if (admitted && !record[4][29]) begin
      cv_flag = FLAG_DATA_INVALID;
      u_cg_flag.sample();
    end
    if (record[2][8:0] != 0 && record[1][24:16] != 0) begin
      cv_flag = FLAG_PARTIAL_DECODE;
      u_cg_flag.sample();
    end

    // admitted users of the frame since it started
    if (admitted) begin
      admitted_users[frame_id] = admitted_users.exists(frame_id) ? admitted_users[frame_id] + 1 : 1;
      cv_users = admitted_users[frame_id];
      u_cg_users.sample();
    end

    if (!jobs.exists(tag)) return;
    job = jobs[tag];
    jobs[tag].completed = 1;

    if (status == ST_WATCHDOG) begin
      cv_stage = job_stage(job, longint'(record[6]));
      u_cg_watchdog.sample();
    end

    // modes of a job that was decoded
    if (!admitted || passes == 0) return;
    words1        = job.words[1];
    cv_modulation = int'(words1[1:0]);
    cv_layers     = $countones(words1[11:8]);
    cv_ranges     = int'(words1[13:12]) + 1;
    cv_extra      = int'(record[7][15:0]);
    u_cg_job.sample();
    if (words1[7]) begin
      cv_retx = 4;
      u_cg_harq.sample();
    end else if (job.harq_read && record[4][15:8] == 0) begin
      cv_retx = int'(words1[6:5]);
      u_cg_harq.sample();
    end

    // ranges against the edges of the used band
    subcarriers = job.subcarriers;
    if (subcarriers == 0) return;
    for (int range = 0; range <= int'(words1[13:12]); range++) begin
      first = job.words[3+range][10:0];
      last  = job.words[3+range][26:16];
      if (first == 0) begin
        cv_edge = EDGE_LOWER_GUARD;
        u_cg_allocation.sample();
      end
      if (int'(last) == subcarriers - 1) begin
        cv_edge = EDGE_UPPER_GUARD;
        u_cg_allocation.sample();
      end
      if (int'(first) < subcarriers / 2 && int'(last) >= subcarriers / 2) begin
        cv_edge = EDGE_ACROSS_DC;
        u_cg_allocation.sample();
      end
    end
  endtask

  task automatic sample_abort(input int unsigned tag);
    if (!jobs.exists(tag)) cv_stage = STAGE_NO_JOB;
    else if (jobs[tag].completed) cv_stage = STAGE_AFTER_COMPLETION;
    else if (jobs[tag].data_written) cv_stage = STAGE_AFTER_DATA;
    else cv_stage = job_stage(jobs[tag], cycle);
    u_cg_abort.sample();
  endtask

  task automatic start_frame(input frame_cfg_t cfg);
    longint unsigned symbol_cycles;
    ev_frame_cut <= frame_open && frame_samples < frame_total;
    if (frame_open) begin
      last_valid     = 1;
      last_frame     = frame;
      last_end_cycle = cycle;
    end

    // back to back: within one symbol period of the end of the previous frame
    if (last_valid && last_frame.fft_size != cfg.fft_size) begin
      symbol_cycles = SAMPLE_CYCLES * longint'(fft_points(last_frame.fft_size) + last_frame.cp_len);
      if (cycle <= last_end_cycle + symbol_cycles) begin
        ev_fft_down <= cfg.fft_size < last_frame.fft_size;
        ev_fft_up   <= cfg.fft_size > last_frame.fft_size;
      end
    end

    frame_open    = 1;
    frame         = cfg;
    frame_samples = 0;
    frame_total   = frame_samples_total(cfg);
    frame_nonzero = '0;
    cv_frame      = cfg;
    u_cg_frame.sample();
    admitted_users.delete(int'(cfg.frame_id));
    foreach (jobs[tag]) begin
      if (!jobs[tag].completed && !jobs[tag].started && jobs[tag].words[0][27:20] == cfg.frame_id)
      begin
        jobs[tag].started     = 1;
        jobs[tag].start_cycle = cycle;
        jobs[tag].subcarriers = cfg.subcarriers;
      end
    end
  endtask

  task automatic end_frame();
    frame_open     = 0;
    last_valid     = 1;
    last_frame     = frame;
    last_end_cycle = cycle;
    ev_dead_antenna <= frame_nonzero != '0 && frame_nonzero != '1;
    foreach (jobs[tag]) begin
      if (jobs[tag].started && !jobs[tag].ended && jobs[tag].words[0][27:20] == frame.frame_id)
      begin
        jobs[tag].ended     = 1;
        jobs[tag].end_cycle = cycle;
      end
    end
  endtask

  task automatic host_write(input logic [15:0] address, input logic [31:0] data);
    int unsigned tag;
    job_t        job;
    if (address == CTRL) enable = data[0];
    if (address == FRAME_CFG0) pending[0] = data;
    if (address == FRAME_CFG1) pending[1] = data;
    if (address == FRAME_CFG2) pending[2] = data;
    if (address == FRAME_CFG3) pending[3] = data;
    if (address == FRAME_COMMIT) begin
      if (cfg_valid(pending)) begin
        ev_commit_replaced <= armed_valid;
        armed       = decode_cfg(pending);
        armed_valid = 1;
      end else begin
        ev_commit_invalid <= 1'b1;
      end
    end
    if (address >= JOB_DESC0 && address < JOB_DESC0 + 16'(4 * DESC_WORDS))
      desc[(address-JOB_DESC0)>>2] = data;
    if (address == JOB_PUSH) begin
      tag              = int'(desc[0][15:0]);
      job.words        = desc;
      job.started      = 0;
      job.ended        = 0;
      job.data_written = 0;
      job.harq_read    = 0;
      job.completed    = 0;
      job.subcarriers  = 0;
      job.start_cycle  = 0;
      job.end_cycle    = 0;
      jobs[tag]        = job;
    end
    if (address == JOB_ABORT) sample_abort(int'(data[15:0]));
    if (address == COMPL_POP) record_next = 0;
    for (int entry = 0; entry < CODE_ENTRIES; entry++) begin
      if (address == CODE_BASE + 16'(entry) * CODE_STRIDE) code_header[entry] = data;
    end
  endtask

  task automatic host_read(input logic [15:0] address, input logic [31:0] data);
    if (address == ERR_STATUS) begin
      for (int bit_index = 0; bit_index < ERR_BITS; bit_index++) begin
        if (data[bit_index]) begin
          cv_err_bit = bit_index;
          u_cg_err_status.sample();
        end
      end
    end
    if (address == JOB_LEVEL && data[4:0] == 5'(JOB_LEVEL_FULL)) ev_job_queue_full <= 1'b1;
    if (address == STATUS && data[STATUS_JOB_FULL]) ev_job_queue_full <= 1'b1;
    if (address == COMPL_LEVEL && data[5:0] == 6'(COMPL_LEVEL_FULL)) ev_compl_ring_full <= 1'b1;
    if (address == STATUS && data[STATUS_COMPL_FULL]) ev_compl_ring_full <= 1'b1;
    if (address == STATUS && data[STATUS_RECORDS_FULL]) ev_records_full <= 1'b1;
    if (address == COMPL_LEVEL && data[5:0] == 0 && completions_seen != 0)
      ev_compl_ring_empty <= 1'b1;

    // a record counts once its eight words are read in order
    if (address >= COMPL_ENTRY0 && address < COMPL_ENTRY0 + 16'(4 * RECORD_WORDS)) begin
      if (int'((address - COMPL_ENTRY0) >> 2) == record_next) begin
        record[record_next] = data;
        record_next++;
      end else if (address == COMPL_ENTRY0) begin
        record[0]   = data;
        record_next = 1;
      end else begin
        record_next = 0;
      end
      if (record_next == RECORD_WORDS) begin
        record_next = 0;
        if (record[0] != '0) sample_completion();
      end
    end
  endtask

  task automatic memory_write_address(input logic [3:0] id, input logic [39:0] address,
                                      input logic [7:0] length);
    logic [39:0] end_address;
    ev_write_limit <= writes_open[id] == STREAM_BURSTS - 1;

    // a request cut at a 4 KB boundary goes on at the boundary
    ev_split_4k <= split_pending[id] && address == split_next[id];
    end_address       = address + (40'(length) + 1) * BEAT_BYTES;
    split_pending[id] = length != 8'd15 && (end_address & PAGE_MASK) == 0;
    split_next[id]    = end_address;

    foreach (jobs[tag]) begin
      if (!jobs[tag].completed && id != 4'd2 && inside_span(
              address,
              {jobs[tag].words[12][7:0], jobs[tag].words[11]},
              output_bytes(
                  jobs[tag].words)
          ))
        jobs[tag].data_written = 1;
    end
  endtask

  task automatic memory_read_address(input logic [39:0] address);
    ev_read_limit <= reads_open == STREAM_BURSTS - 1;
    foreach (jobs[tag]) begin
      if (!jobs[tag].completed && !jobs[tag].words[1][7] && inside_span(
              address, {jobs[tag].words[8][7:0], jobs[tag].words[7]}, harq_bytes(jobs[tag].words)
          ))
        jobs[tag].harq_read = 1;
    end
  endtask

  initial begin
    released         = 0;
    completions_seen = 0;
  end

  always @(posedge i_clk) begin
    rst_n_r              <= i_rst_n;
    ev_input_overflow    <= 1'b0;
    ev_frame_dropped     <= 1'b0;
    ev_frame_cut         <= 1'b0;
    ev_fft_down          <= 1'b0;
    ev_fft_up            <= 1'b0;
    ev_dead_antenna      <= 1'b0;
    ev_commit_invalid    <= 1'b0;
    ev_commit_replaced   <= 1'b0;
    ev_job_queue_full    <= 1'b0;
    ev_compl_ring_full   <= 1'b0;
    ev_compl_ring_empty  <= 1'b0;
    ev_records_full      <= 1'b0;
    ev_write_limit       <= 1'b0;
    ev_read_limit        <= 1'b0;
    ev_split_4k          <= 1'b0;
    ev_reset_bursts_open <= 1'b0;
    ev_reset_samples     <= 1'b0;
    ev_reset_host_busy   <= 1'b0;
    ev_reset_jobs_open   <= 1'b0;

    if (!i_rst_n) begin
      // reset in mid-traffic
      if (released && rst_n_r) begin
        ev_reset_bursts_open <= reads_open != 0 || writes_open.sum() != 0;
        ev_reset_samples <= sample_recent != 0;
        ev_reset_host_busy <= host_busy;
        ev_reset_jobs_open <= jobs.num() > completions_seen;
      end
      cycle       = 0;
      armed_valid = 0;
      enable      = 0;
      frame_open  = 0;
      last_valid  = 0;
      record_next = 0;
      reads_open  = 0;
      foreach (writes_open[id]) begin
        writes_open[id]   = 0;
        split_pending[id] = 0;
      end
      jobs.delete();
      admitted_users.delete();
      completions_seen = 0;
      code_header      = '0;
      host_read_open   = 0;
      host_write_open  = 0;
      host_busy        = 0;
    end else begin
      released = 1;
      cycle++;

      // antennas
      sample_recent = i_ant_tvalid != '0 ? SAMPLE_CYCLES : (sample_recent != 0 ? sample_recent - 1 : 0);
      // The source ignores TREADY, so a frame start counts as offered while the inputs are
      // enabled, even when a full time buffer refuses the sample.
      if (enable && i_ant_tvalid[0] && i_ant_tuser[0]) begin
        if (armed_valid) begin
          start_frame(armed);
          armed_valid = 0;
        end else begin
          ev_frame_dropped <= 1'b1;
          ev_frame_cut     <= frame_open && frame_samples < frame_total;
          if (frame_open) end_frame();
        end
      end
      if (frame_open) begin
        for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
          if (i_ant_tvalid[antenna] && i_ant_tdata[antenna] != '0) frame_nonzero[antenna] = 1'b1;
          if (enable && i_ant_tvalid[antenna] && !o_ant_tready[antenna]) ev_input_overflow <= 1'b1;
        end
        if (i_ant_tvalid[0]) frame_samples++;
        if (frame_samples == frame_total) end_frame();
      end

      // host port
      if (i_s_axil_awvalid && o_s_axil_awready)
        host_write(i_s_axil_awaddr & WORD_MASK, i_s_axil_wdata);
      if (i_s_axil_arvalid && o_s_axil_arready) read_address = i_s_axil_araddr & WORD_MASK;
      if (o_s_axil_rvalid && i_s_axil_rready) host_read(read_address, o_s_axil_rdata);

      // The host's valids and the block's responses are low in reset, so an access in progress
      // is judged from the cycle before it: offered, or taken and not yet answered.
      if (i_s_axil_arvalid && o_s_axil_arready) host_read_open = 1;
      if (o_s_axil_rvalid && i_s_axil_rready) host_read_open = 0;
      if (i_s_axil_awvalid && o_s_axil_awready) host_write_open = 1;
      if (o_s_axil_bvalid && i_s_axil_bready) host_write_open = 0;
      host_busy = i_s_axil_arvalid || i_s_axil_awvalid || host_read_open || host_write_open;

      // memory port
      if (o_m_axi_awvalid && i_m_axi_awready) begin
        memory_write_address(o_m_axi_awid, o_m_axi_awaddr, o_m_axi_awlen);
        writes_open[o_m_axi_awid]++;
      end
      if (i_m_axi_bvalid && o_m_axi_bready) begin
        writes_open[i_m_axi_bid]--;
        if (i_m_axi_bresp != 2'b00) begin
          cv_axi = i_m_axi_bid == 4'd2 ? AXI_HARQ_WRITE_ERROR : AXI_DATA_WRITE_ERROR;
          u_cg_axi_error.sample();
        end
      end
      if (o_m_axi_arvalid && i_m_axi_arready) begin
        memory_read_address(o_m_axi_araddr);
        reads_open++;
      end
      if (i_m_axi_rvalid && o_m_axi_rready) begin
        if (i_m_axi_rlast) reads_open--;
        if (i_m_axi_rresp != 2'b00) begin
          cv_axi = AXI_HARQ_READ_ERROR;
          u_cg_axi_error.sample();
        end
      end
    end
  end

  // frames and antennas
  c_input_overflow :
  cover property (@(posedge i_clk) ev_input_overflow);
  c_frame_dropped :
  cover property (@(posedge i_clk) ev_frame_dropped);
  c_frame_cut :
  cover property (@(posedge i_clk) ev_frame_cut);
  c_fft_change_down :
  cover property (@(posedge i_clk) ev_fft_down);
  c_fft_change_up :
  cover property (@(posedge i_clk) ev_fft_up);
  c_dead_antenna :
  cover property (@(posedge i_clk) ev_dead_antenna);

  // host port
  c_commit_invalid :
  cover property (@(posedge i_clk) ev_commit_invalid);
  c_commit_replaced :
  cover property (@(posedge i_clk) ev_commit_replaced);
  c_job_queue_full :
  cover property (@(posedge i_clk) ev_job_queue_full);
  c_compl_ring_full :
  cover property (@(posedge i_clk) ev_compl_ring_full);
  c_compl_ring_empty :
  cover property (@(posedge i_clk) ev_compl_ring_empty);
  c_records_full :
  cover property (@(posedge i_clk) ev_records_full);
  c_host_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_bvalid && i_s_axil_bready && o_s_axil_bresp != 2'b00);
  c_host_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_rvalid && i_s_axil_rready && o_s_axil_rresp != 2'b00);
  c_irq_completion :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_irq_completion));
  c_irq_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_irq_error));
  c_irq_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_irq_frame));

  // memory port
  c_mem_aw_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axi_awvalid && !i_m_axi_awready);
  c_mem_w_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axi_wvalid && !i_m_axi_wready);
  c_mem_ar_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axi_arvalid && !i_m_axi_arready);
  c_mem_write_limit :
  cover property (@(posedge i_clk) ev_write_limit);
  c_mem_read_limit :
  cover property (@(posedge i_clk) ev_read_limit);
  c_mem_split_4k :
  cover property (@(posedge i_clk) ev_split_4k);

  // reset
  c_reset_bursts_open :
  cover property (@(posedge i_clk) ev_reset_bursts_open);
  c_reset_samples :
  cover property (@(posedge i_clk) ev_reset_samples);
  c_reset_host_busy :
  cover property (@(posedge i_clk) ev_reset_host_busy);
  c_reset_jobs_open :
  cover property (@(posedge i_clk) ev_reset_jobs_open);
  c_reset_first_host_access :
  cover property (@(posedge i_clk)
      released && !rst_n_r && i_rst_n && (i_s_axil_arvalid || i_s_axil_awvalid));
  c_reset_first_sample_refused :
  cover property (@(posedge i_clk)
      released && !rst_n_r && i_rst_n && (i_ant_tvalid & ~o_ant_tready) != '0);

endmodule

bind bnc_top bnc_cover u_cover (.*);
