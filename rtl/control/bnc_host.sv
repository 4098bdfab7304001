module bnc_host
  import bnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input logic [2:0] i_s_axil_awprot,
    input logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input logic [3:0] i_s_axil_wstrb,
    output logic o_s_axil_bvalid,
    input logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input logic [2:0] i_s_axil_arprot,
    output logic o_s_axil_rvalid,
    input logic i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,
    output logic o_irq_completion,
    output logic o_irq_error,
    output logic o_irq_frame,
    output logic o_enable,
    output logic o_armed_valid,
    output frame_cfg_t o_armed_cfg,
    input logic i_armed_take,
    input logic i_start_room,
    input frame_event_t i_event,
    input chan_frame_t i_chan_frame,
    output user_cfg_t [NUM_USERS-1:0] o_users,
    output code_write_t o_code_write,
    output logic [CRC_W-1:0] o_crc_poly,
    output logic [15:0] o_noise_floor,
    output cycle_t o_watchdog_limit,
    output cycle_t o_latency_budget,
    output cycle_t o_cycle,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    output logic o_job_valid,
    input logic i_job_ready,
    output host_job_t o_job,
    output logic o_abort_valid,
    output logic [15:0] o_abort_tag,
    input logic i_abort_miss,
    input logic i_compl_valid,
    output logic o_compl_ready,
    input completion_t i_compl
);

  logic rst_n;
  logic rst_n_nxt;
  logic port_rst_n;

  // The reset stages and the handshake registers towards the other units take
  // i_rst_n through a copy, which keeps their load off the gates of the bus
  // outputs.
  bnc_reset_copy u_reset_copy (
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n_nxt)
  );

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (rst_n_nxt),
      .o_rst_n (rst_n)
  );

  // The bus handshakes and interrupts are gated by a reset copy of their own,
  // so that they do not wait for the unit's reset tree.
  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (rst_n_nxt),
      .o_rst_n (port_rst_n)
  );

  import bnc_control_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int WORD_W = AXIL_ADDR_W - 2;

  typedef logic [WORD_W-1:0] word_t;

  // word addresses of the registers
  localparam word_t WORD_ID = word_t'(REG_ID >> 2);
  localparam word_t WORD_CTRL = word_t'(REG_CTRL >> 2);
  localparam word_t WORD_STATUS = word_t'(REG_STATUS >> 2);
  localparam word_t WORD_IRQ_STATUS = word_t'(REG_IRQ_STATUS >> 2);
  localparam word_t WORD_IRQ_ENABLE = word_t'(REG_IRQ_ENABLE >> 2);
  localparam word_t WORD_ERR_STATUS = word_t'(REG_ERR_STATUS >> 2);
  localparam word_t WORD_CYCLE = word_t'(REG_CYCLE >> 2);
  localparam word_t WORD_FRAME_CFG0 = word_t'(REG_FRAME_CFG0 >> 2);
  localparam word_t WORD_FRAME_CFG1 = word_t'(REG_FRAME_CFG1 >> 2);
  localparam word_t WORD_FRAME_CFG2 = word_t'(REG_FRAME_CFG2 >> 2);
  localparam word_t WORD_FRAME_CFG3 = word_t'(REG_FRAME_CFG3 >> 2);
  localparam word_t WORD_FRAME_COMMIT = word_t'(REG_FRAME_COMMIT >> 2);
  localparam word_t WORD_FRAME_ARMED = word_t'(REG_FRAME_ARMED >> 2);
  localparam word_t WORD_FRAME_CURRENT = word_t'(REG_FRAME_CURRENT >> 2);
  localparam word_t WORD_WATCHDOG = word_t'(REG_WATCHDOG >> 2);
  localparam word_t WORD_LATENCY = word_t'(REG_LATENCY >> 2);
  localparam word_t WORD_CRC_POLY = word_t'(REG_CRC_POLY >> 2);
  localparam word_t WORD_JOB_ABORT = word_t'(REG_JOB_ABORT >> 2);
  localparam word_t WORD_COMPL_THRESH = word_t'(REG_COMPL_THRESH >> 2);
  localparam word_t WORD_NOISE_FLOOR = word_t'(REG_NOISE_FLOOR >> 2);
  localparam word_t WORD_CODE_CTRL = word_t'(REG_CODE_CTRL >> 2);
  localparam word_t WORD_CODE_STATUS = word_t'(REG_CODE_STATUS >> 2);
  localparam word_t WORD_FRAME_DROPS = word_t'(REG_FRAME_DROPS >> 2);
  localparam word_t WORD_OVERFLOWS = word_t'(REG_OVERFLOWS >> 2);
  localparam word_t WORD_NOISE_FRAME = word_t'(REG_NOISE_FRAME >> 2);
  localparam word_t WORD_NOISE_VAR = word_t'(REG_NOISE_VAR >> 2);
  localparam word_t WORD_FRAME_REFUSALS = word_t'(REG_FRAME_REFUSALS >> 2);
  localparam word_t WORD_JOB_DESC = word_t'(REG_JOB_DESC >> 2);
  localparam word_t WORD_JOB_PUSH = word_t'(REG_JOB_PUSH >> 2);
  localparam word_t WORD_JOB_LEVEL = word_t'(REG_JOB_LEVEL >> 2);
  localparam word_t WORD_COMPL_ENTRY = word_t'(REG_COMPL_ENTRY >> 2);
  localparam word_t WORD_COMPL_POP = word_t'(REG_COMPL_POP >> 2);
  localparam word_t WORD_COMPL_LEVEL = word_t'(REG_COMPL_LEVEL >> 2);
  localparam word_t WORD_USER_FIRST = word_t'(REG_USER_BASE >> 2);
  localparam word_t WORD_USER_LAST = word_t'((32'(REG_USER_BASE) + NUM_USERS * 32'(REG_USER_STRIDE)) >> 2) - 1'b1;
  localparam word_t WORD_SLOT_DROPS_FIRST = word_t'(REG_USER_SLOT_DROPS >> 2);
  localparam word_t WORD_SLOT_DROPS_LAST = WORD_SLOT_DROPS_FIRST + word_t'(NUM_USERS - 1);
  localparam word_t WORD_CODE_FIRST = word_t'(REG_CODE_BASE >> 2);
  localparam word_t WORD_CODE_LAST = word_t'((32'(REG_CODE_BASE) + NUM_CODES * 32'(REG_CODE_STRIDE)) >> 2) - 1'b1;
  localparam int CODE_HEADER_WORDS = 8;

  function automatic logic is_user(word_t word);
    return word >= WORD_USER_FIRST && word <= WORD_USER_LAST;
  endfunction

  function automatic logic is_slot_drops(word_t word);
    return word >= WORD_SLOT_DROPS_FIRST && word <= WORD_SLOT_DROPS_LAST;
  endfunction

  function automatic logic is_code(word_t word);
    return word >= WORD_CODE_FIRST && word <= WORD_CODE_LAST &&
        (word[8] || word[8:0] < 9'(CODE_HEADER_WORDS));
  endfunction

  function automatic logic is_mapped(word_t word);
    case (word)
      WORD_ID, WORD_CTRL, WORD_STATUS, WORD_IRQ_STATUS, WORD_IRQ_ENABLE, WORD_ERR_STATUS,
      WORD_CYCLE, WORD_FRAME_CFG0, WORD_FRAME_CFG1, WORD_FRAME_CFG2, WORD_FRAME_CFG3,
      WORD_FRAME_COMMIT, WORD_FRAME_ARMED, WORD_FRAME_CURRENT, WORD_WATCHDOG, WORD_LATENCY,
      WORD_CRC_POLY, WORD_JOB_ABORT, WORD_COMPL_THRESH, WORD_NOISE_FLOOR, WORD_CODE_CTRL,
      WORD_CODE_STATUS, WORD_FRAME_DROPS, WORD_OVERFLOWS, WORD_NOISE_FRAME, WORD_NOISE_VAR,
      WORD_FRAME_REFUSALS, WORD_JOB_PUSH, WORD_JOB_LEVEL, WORD_COMPL_POP, WORD_COMPL_LEVEL:
      return 1'b1;
      default: begin
        if (word >= WORD_JOB_DESC && word < WORD_JOB_DESC + word_t'(DESC_WORDS)) begin
          return 1'b1;
        end
        if (word >= WORD_COMPL_ENTRY && word < WORD_COMPL_ENTRY + word_t'(COMPL_WORDS)) begin
          return 1'b1;
        end
        return is_user(word) || is_slot_drops(word) || is_code(word);
      end
    endcase
  endfunction

  // bus state
  logic write_ready_r;
  logic write_ready_nxt;
  logic write_accept;
  logic write_r;
  word_t write_word_r;
  logic [31:0] write_data_r;
  logic write_mapped_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic read_accept;
  logic read_pending_r;
  word_t read_word_r;
  logic rvalid_r;
  logic [31:0] rdata_r;
  logic [1:0] rresp_r;
  logic [31:0] read_data;
  logic rvalid_nxt;
  logic arready_nxt;

  // bus port copies
  logic awready_port_r;
  logic write_ready_port_r;
  logic bvalid_port_r;
  logic arready_port_r;
  logic rvalid_port_r;

  // write strobes
  logic write_reg;
  logic [3:0] cfg_write;
  logic commit_write;
  logic push_write;
  logic pop_write;
  logic abort_write;
  logic code_ctrl_write;
  logic user_write;
  logic slot_drops_write;
  logic code_write;
  logic [DESC_STORED-1:0] desc_write;

  // registers
  logic enable_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [ERR_BITS-1:0] err_status_r;
  logic [ERR_BITS-1:0] err_set;
  cycle_t cycle_r;
  cycle_t watchdog_r;
  cycle_t latency_r;
  logic [CRC_W-1:0] crc_poly_r;
  logic [5:0] compl_thresh_r;
  logic [15:0] noise_floor_r;
  logic [DESC_STORED-1:0][31:0] desc_words_r;
  logic abort_valid_r;
  logic [15:0] abort_tag_r;
  logic irq_completion_r;
  logic irq_error_r;
  logic irq_frame_r;

  // frame configuration
  logic [3:0][31:0] cfg_words;
  frame_id_t pending_id;
  logic armed_valid;
  logic armed_port;
  frame_cfg_t armed_cfg;
  logic armed_change;
  logic started;
  frame_id_t current;
  logic [31:0] frame_drops;
  logic [31:0] frame_refusals;
  logic [FRAME_IDS-1:0] refused;
  logic [31:0] overflows;
  logic noise_valid;
  frame_id_t noise_frame_id;
  logic [NOISE_COUNT_W-1:0] noise_count;
  logic [NOISE_VAR_W-1:0] noise_var;
  logic frame_start;
  logic frame_end;
  logic [ERR_BITS-1:0] frame_error;
  logic frame_busy;

  // jobs
  logic job_valid;
  frame_id_t job_frame_id;
  logic [CODE_W-1:0] job_code;
  logic job_overflow;
  logic [4:0] job_level;
  logic job_busy;
  logic job_wait;
  logic code_hold;
  logic admit_pending;
  logic [NUM_CODES-1:0] code_in_use;

  // code table
  logic [31:0] code_rd_data;
  code_info_t [NUM_CODES-1:0] codes;
  logic [NUM_CODES-1:0] code_valid;
  code_result_e code_result;
  logic code_dropped;
  logic code_refused;

  // users
  logic [31:0] user_rd_data;
  logic [31:0] slot_drops_rd_data;

  // completions
  logic compl_push;
  logic compl_ring_ready;
  logic compl_ready_r;
  logic compl_head_valid;
  completion_t compl_head;
  logic [5:0] compl_count;
  logic compl_pop;
  logic [COMPL_WORDS-1:0][31:0] compl_words;
  logic compl_level_hit;

  // Write channel. The address and data are taken together in the cycle after
  // both are seen valid, so that awready and wready come from a register. The
  // ready can rise as the previous response is taken, which keeps one write
  // every three cycles.
  assign write_ready_nxt = i_s_axil_awvalid && i_s_axil_wvalid && !write_ready_r && !write_r &&
      (!bvalid_r || i_s_axil_bready);
  // A write taken in the first cycle of a reset, while the port already shows
  // wready low, is dropped by the reset term of write_reg. This keeps i_rst_n
  // off the enables of the write registers.
  assign write_accept = write_ready_r && rst_n && i_s_axil_awvalid && i_s_axil_wvalid;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      write_ready_r <= 1'b0;
      write_r       <= 1'b0;
      bvalid_r      <= 1'b0;
      bresp_r       <= RESP_OKAY;
    end else begin
      write_ready_r <= write_ready_nxt;
      write_r <= write_accept;
      if (write_r) begin
        bvalid_r <= 1'b1;
        bresp_r  <= write_mapped_r ? RESP_OKAY : RESP_SLVERR;
      end else if (i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_accept) begin
      write_word_r   <= i_s_axil_awaddr[AXIL_ADDR_W-1:2];
      write_data_r   <= i_s_axil_wdata;
      write_mapped_r <= is_mapped(i_s_axil_awaddr[AXIL_ADDR_W-1:2]);
    end
  end

  assign o_s_axil_bresp = bresp_r;

  // read channel
  assign read_accept = i_s_axil_arvalid && !read_pending_r && !rvalid_r && rst_n;
  assign rvalid_nxt = read_pending_r || (rvalid_r && !i_s_axil_rready);
  assign arready_nxt = !read_accept && !rvalid_nxt;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      read_pending_r <= 1'b0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      read_pending_r <= read_accept;
      if (read_pending_r) begin
        rvalid_r <= 1'b1;
        rresp_r  <= is_mapped(read_word_r) ? RESP_OKAY : RESP_SLVERR;
        rdata_r  <= is_mapped(read_word_r) ? read_data : '0;
      end else if (i_s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_accept) begin
      read_word_r <= i_s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  assign o_s_axil_rdata = rdata_r;
  assign o_s_axil_rresp = rresp_r;

  // write decode, applied the cycle after the handshake
  assign write_reg = write_r && write_mapped_r && rst_n;
  assign commit_write = write_reg && write_word_r == WORD_FRAME_COMMIT;
  assign push_write = write_reg && write_word_r == WORD_JOB_PUSH;
  assign pop_write = write_reg && write_word_r == WORD_COMPL_POP;
  assign abort_write = write_reg && write_word_r == WORD_JOB_ABORT;
  assign code_ctrl_write = write_reg && write_word_r == WORD_CODE_CTRL;
  assign user_write = write_reg && is_user(write_word_r);
  assign slot_drops_write = write_reg && is_slot_drops(write_word_r);
  assign code_write = write_reg && is_code(write_word_r);

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      cfg_write[word] = write_reg && write_word_r == WORD_FRAME_CFG0 + word_t'(word);
    end
    for (int word = 0; word < DESC_STORED; word++) begin
      desc_write[word] = write_reg && write_word_r == WORD_JOB_DESC + word_t'(word);
    end
  end

  // control registers
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      enable_r <= 1'b0;
      irq_enable_r <= '0;
      watchdog_r <= WATCHDOG_RESET;
      latency_r <= LATENCY_RESET;
      crc_poly_r <= CRC_POLY_RESET;
      compl_thresh_r <= 6'd1;
      noise_floor_r <= NOISE_FLOOR_RESET;
      desc_words_r <= '0;
    end else if (write_reg) begin
      case (write_word_r)
        WORD_CTRL: enable_r <= write_data_r[0];
        WORD_IRQ_ENABLE: irq_enable_r <= write_data_r[IRQ_BITS-1:0];
        WORD_WATCHDOG: watchdog_r <= write_data_r;
        WORD_LATENCY: latency_r <= write_data_r;
        WORD_CRC_POLY: crc_poly_r <= write_data_r[CRC_W-1:0];
        WORD_COMPL_THRESH: compl_thresh_r <= write_data_r[5:0];
        WORD_NOISE_FLOOR: noise_floor_r <= write_data_r[15:0];
        default: ;
      endcase
      for (int word = 0; word < DESC_STORED; word++) begin
        if (desc_write[word]) begin
          desc_words_r[word] <= write_data_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // abort
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      abort_valid_r <= 1'b0;
      abort_tag_r   <= '0;
    end else begin
      abort_valid_r <= rst_n_nxt && abort_write;
      if (abort_write) begin
        abort_tag_r <= write_data_r[15:0];
      end
    end
  end

  // frame configuration
  always_comb begin
    frame_busy = admit_pending && job_frame_id == pending_id;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (i_jobs[job].valid && i_jobs[job].frame_id == pending_id) begin
        frame_busy = 1'b1;
      end
    end
  end

  bnc_host_frame u_frame (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_block_rst_n   (rst_n_nxt),
      .i_cfg_write     (cfg_write),
      .i_commit        (commit_write),
      .i_wdata         (write_data_r),
      .i_frame_busy    (frame_busy),
      .i_armed_take    (i_armed_take),
      .i_event         (i_event),
      .i_chan_frame    (i_chan_frame),
      .o_cfg_words     (cfg_words),
      .o_pending_id    (pending_id),
      .o_armed_valid   (armed_valid),
      .o_armed_port    (armed_port),
      .o_armed_cfg     (armed_cfg),
      .o_armed_change  (armed_change),
      .o_started       (started),
      .o_current       (current),
      .o_frame_drops   (frame_drops),
      .o_frame_refusals(frame_refusals),
      .o_refused       (refused),
      .o_overflows     (overflows),
      .o_noise_valid   (noise_valid),
      .o_noise_frame_id(noise_frame_id),
      .o_noise_count   (noise_count),
      .o_noise_var     (noise_var),
      .o_frame_start   (frame_start),
      .o_frame_end     (frame_end),
      .o_error         (frame_error)
  );

  // job queue and validation
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      code_in_use[code] = code_hold && code_valid[code] && job_code == CODE_W'(code);
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (i_jobs[job].valid && !i_jobs[job].stopped && i_jobs[job].code == CODE_W'(code)) begin
          code_in_use[code] = 1'b1;
        end
      end
    end
  end

  bnc_job_check u_job_check (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_block_rst_n  (rst_n_nxt),
      .i_push         (push_write),
      .i_push_desc    (desc_from_words(desc_words_r)),
      .o_overflow     (job_overflow),
      .o_level        (job_level),
      .i_armed_valid  (armed_valid),
      .i_armed_cfg    (armed_cfg),
      .i_armed_change (armed_change),
      .i_started      (started),
      .i_current      (current),
      .i_refused      (refused),
      .i_users        (o_users),
      .i_codes        (codes),
      .i_jobs         (i_jobs),
      .o_job_valid    (job_valid),
      .i_job_ready    (i_job_ready),
      .o_job          (o_job),
      .o_frame_id     (job_frame_id),
      .o_code         (job_code),
      .o_busy         (job_busy),
      .o_wait         (job_wait),
      .o_code_hold    (code_hold),
      .o_admit_pending(admit_pending)
  );

  // code table
  bnc_code_shadow u_code_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_write        (code_write),
      .i_word         (12'(write_word_r - WORD_CODE_FIRST)),
      .i_wdata        (write_data_r),
      .i_ctrl_write   (code_ctrl_write),
      .i_in_use       (code_in_use),
      .i_rd_word      (12'(read_word_r - WORD_CODE_FIRST)),
      .o_rd_data      (code_rd_data),
      .o_codes        (codes),
      .o_valid        (code_valid),
      .o_result       (code_result),
      .o_code_write   (o_code_write),
      .o_write_dropped(code_dropped),
      .o_refused      (code_refused)
  );

  // users
  bnc_user_table u_user_table (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_write             (user_write),
      .i_word              (7'(write_word_r - WORD_USER_FIRST)),
      .i_wdata             (write_data_r),
      .i_rd_word           (7'(read_word_r - WORD_USER_FIRST)),
      .o_rd_data           (user_rd_data),
      .i_slot_drops_write  (slot_drops_write),
      .i_slot_drops_user   (USER_W'(write_word_r - WORD_SLOT_DROPS_FIRST)),
      .i_rd_slot_drops_user(USER_W'(read_word_r - WORD_SLOT_DROPS_FIRST)),
      .o_rd_slot_drops     (slot_drops_rd_data),
      .i_compl             (compl_push),
      .i_compl_data        (i_compl),
      .o_users             (o_users)
  );

  // Completion ring. The push ready at the port is a register of its own,
  // formed from the ring's next count and the reset input.
  assign compl_push = i_compl_valid && compl_ring_ready;
  assign compl_pop  = pop_write && compl_head_valid;

  bnc_fifo #(
      .WIDTH  ($bits(completion_t)),
      .DEPTH  (COMPL_RING_DEPTH),
      .USE_RAM(1'b1)
  ) u_compl_ring (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(i_compl_valid),
      .o_push_ready(compl_ring_ready),
      .i_push_data (i_compl),
      .o_pop_valid (compl_head_valid),
      .i_pop_ready (compl_pop),
      .o_pop_data  (compl_head),
      .o_count     (compl_count)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      compl_ready_r <= rst_n_nxt;
    end else begin
      compl_ready_r <= rst_n_nxt &&
          compl_count + 6'(compl_push) - 6'(compl_pop) != 6'(COMPL_RING_DEPTH);
    end
  end

  assign o_compl_ready = compl_ready_r;
  assign compl_words = compl_head_valid ? compl_to_words(compl_head) : '0;
  assign compl_level_hit = compl_count != '0 &&
      compl_count >= ((compl_thresh_r == '0) ? 6'd1 : compl_thresh_r);

  // error and interrupt status
  always_comb begin
    err_set = frame_error;
    err_set[ERR_JOB_OVERFLOW] = job_overflow;
    err_set[ERR_COMPL_UNDERFLOW] = pop_write && !compl_head_valid;
    err_set[ERR_ABORT_MISS] = i_abort_miss;
    err_set[ERR_CODE_WRITE_DROPPED] = code_dropped;
    err_set[ERR_CODE_REFUSED] = code_refused;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      err_status_r <= '0;
      irq_status_r <= '0;
    end else begin
      if (write_reg && write_word_r == WORD_ERR_STATUS) begin
        err_status_r <= (err_status_r & ~write_data_r[ERR_BITS-1:0]) | err_set;
      end else begin
        err_status_r <= err_status_r | err_set;
      end
      irq_status_r[IRQ_COMPLETION] <= compl_level_hit;
      for (int bit_index = IRQ_ERROR; bit_index < IRQ_BITS; bit_index++) begin
        if (write_reg && write_word_r == WORD_IRQ_STATUS && write_data_r[bit_index]) begin
          irq_status_r[bit_index] <= 1'b0;
        end
      end
      if ((err_set & ~err_status_r) != '0) begin
        irq_status_r[IRQ_ERROR] <= 1'b1;
      end
      if (frame_start) begin
        irq_status_r[IRQ_FRAME_START] <= 1'b1;
      end
      if (frame_end) begin
        irq_status_r[IRQ_FRAME_END] <= 1'b1;
      end
    end
  end

  // The bus handshakes and interrupts are registers of their own, gated by
  // the port reset stage and by i_rst_n, because AXI4 wants them low from the
  // first cycle of a reset. The bus registers that they copy are kept as well,
  // because synthesis merges registers with the same input unless both are.
  // The two reset terms are joined in one kept net for them. The mapper can
  // still take both terms into each output gate, which then loads the port
  // reset stage with every bus output.
  (* keep *)
  logic bus_rst_n;

  assign bus_rst_n = port_rst_n && i_rst_n;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      awready_port_r <= 1'b0;
      write_ready_port_r <= 1'b0;
      bvalid_port_r <= 1'b0;
      arready_port_r <= 1'b1;
      rvalid_port_r <= 1'b0;
      irq_completion_r <= 1'b0;
      irq_error_r <= 1'b0;
      irq_frame_r <= 1'b0;
    end else begin
      awready_port_r <= write_ready_nxt;
      write_ready_port_r <= write_ready_nxt;
      bvalid_port_r <= write_r || (bvalid_r && !i_s_axil_bready);
      arready_port_r <= arready_nxt;
      rvalid_port_r <= rvalid_nxt;
      irq_completion_r <= irq_status_r[IRQ_COMPLETION] && irq_enable_r[IRQ_COMPLETION];
      irq_error_r <= irq_status_r[IRQ_ERROR] && irq_enable_r[IRQ_ERROR];
      irq_frame_r <= (irq_status_r[IRQ_FRAME_START] && irq_enable_r[IRQ_FRAME_START]) ||
          (irq_status_r[IRQ_FRAME_END] && irq_enable_r[IRQ_FRAME_END]);
    end
  end

  assign o_s_axil_awready = awready_port_r && bus_rst_n;
  assign o_s_axil_wready  = write_ready_port_r && bus_rst_n;
  assign o_s_axil_bvalid  = bvalid_port_r && bus_rst_n;
  assign o_s_axil_arready = arready_port_r && bus_rst_n;
  assign o_s_axil_rvalid  = rvalid_port_r && bus_rst_n;

  // read multiplexer
  always_comb begin
    read_data = '0;
    case (read_word_r)
      WORD_ID: read_data = BNC_ID;
      WORD_CTRL: read_data[0] = enable_r;
      WORD_STATUS: begin
        read_data[0] = armed_valid;
        read_data[1] = started;
        read_data[2] = job_level == 5'(JOB_QUEUE_DEPTH);
        read_data[3] = job_busy;
        read_data[4] = job_wait;
        read_data[5] = !compl_ring_ready;
        read_data[6] = !i_start_room;
      end
      WORD_IRQ_STATUS: read_data[IRQ_BITS-1:0] = irq_status_r;
      WORD_IRQ_ENABLE: read_data[IRQ_BITS-1:0] = irq_enable_r;
      WORD_ERR_STATUS: read_data[ERR_BITS-1:0] = err_status_r;
      WORD_CYCLE: read_data = cycle_r;
      WORD_FRAME_CFG0: read_data = cfg_words[0];
      WORD_FRAME_CFG1: read_data = cfg_words[1];
      WORD_FRAME_CFG2: read_data = cfg_words[2];
      WORD_FRAME_CFG3: read_data = cfg_words[3];
      WORD_FRAME_ARMED: read_data = {armed_valid, 23'b0, armed_cfg.frame_id};
      WORD_FRAME_CURRENT: read_data = {started, 23'b0, current};
      WORD_WATCHDOG: read_data = watchdog_r;
      WORD_LATENCY: read_data = latency_r;
      WORD_CRC_POLY: read_data[CRC_W-1:0] = crc_poly_r;
      WORD_COMPL_THRESH: read_data[5:0] = compl_thresh_r;
      WORD_NOISE_FLOOR: read_data[15:0] = noise_floor_r;
      WORD_CODE_STATUS: read_data = {12'b0, code_result, code_in_use, code_valid};
      WORD_FRAME_DROPS: read_data = frame_drops;
      WORD_FRAME_REFUSALS: read_data = frame_refusals;
      WORD_OVERFLOWS: read_data = overflows;
      WORD_NOISE_FRAME: begin
        read_data[31] = noise_valid;
        read_data[FRAME_ID_W+:NOISE_COUNT_W] = noise_count;
        read_data[FRAME_ID_W-1:0] = noise_frame_id;
      end
      WORD_NOISE_VAR: read_data = 32'(noise_var);
      WORD_JOB_LEVEL: read_data[4:0] = job_level;
      WORD_COMPL_LEVEL: read_data[5:0] = compl_count;
      default: begin
        if (read_word_r >= WORD_JOB_DESC && read_word_r < WORD_JOB_DESC + word_t'(DESC_STORED)) begin
          read_data = desc_words_r[4'(read_word_r-WORD_JOB_DESC)];
        end else if (read_word_r >= WORD_COMPL_ENTRY &&
                     read_word_r < WORD_COMPL_ENTRY + word_t'(COMPL_WORDS)) begin
          read_data = compl_words[3'(read_word_r-WORD_COMPL_ENTRY)];
        end else if (is_user(read_word_r)) begin
          read_data = user_rd_data;
        end else if (is_slot_drops(read_word_r)) begin
          read_data = slot_drops_rd_data;
        end else if (is_code(read_word_r)) begin
          read_data = code_rd_data;
        end
      end
    endcase
  end

  // protection, strobes and byte offsets are ignored
  logic unused_bus;

  assign unused_bus = ^{i_s_axil_awprot, i_s_axil_arprot, i_s_axil_wstrb, i_s_axil_awaddr[1:0],
                        i_s_axil_araddr[1:0]};

  // interrupts
  assign o_irq_completion = irq_completion_r && bus_rst_n;
  assign o_irq_error = irq_error_r && bus_rst_n;
  assign o_irq_frame = irq_frame_r && bus_rst_n;

  // The handshakes towards the other units leave registers that also take
  // i_rst_n into their next state. They are low in exactly the cycles of the
  // unit's reset, with no gate between the register and the port.
  assign o_armed_valid = armed_port;
  assign o_job_valid = job_valid;
  assign o_abort_valid = abort_valid_r;

  // configuration outputs
  assign o_enable = enable_r;
  assign o_armed_cfg = armed_cfg;
  assign o_crc_poly = crc_poly_r;
  assign o_noise_floor = noise_floor_r;
  assign o_watchdog_limit = watchdog_r;
  assign o_latency_budget = latency_r;
  assign o_cycle = cycle_r;
  assign o_abort_tag = abort_tag_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      {o_s_axil_rdata, o_s_axil_rresp}
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n) write_accept |-> !write_r && !bvalid_r);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_s_axil_wready |-> $past(i_s_axil_awvalid && i_s_axil_wvalid));

  assert property (@(posedge i_clk) disable iff (!rst_n) read_accept |-> !rvalid_r);

  assert property (@(posedge i_clk) o_compl_ready == (compl_ring_ready && rst_n));

  assert property (@(posedge i_clk) o_abort_valid == ($past(abort_write) && rst_n));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_compl_valid && !o_compl_ready |=> i_compl_valid && $stable(
      i_compl
  ));

endmodule
