module tb_scheduler;
  import bnc_pkg::*;

  localparam int MAX_JOBS = 4096;
  localparam int MAX_FRAMES = 256;
  localparam cycle_t LATENCY = 32'd33792;

  typedef struct {
    int              tag;
    user_t           user;
    int              frame;
    int              num_cw;
    int              e_len;
    modulation_e     modulation;
    bit              harq_combine;
    bit              immediate;
    bit              late;
    invalid_reason_e reason;
    bit              offered;
    bit              admitted;
    int              slot;
    int              cw_base;
    int              reported;
    int              issued;
    int              results;
    int              crc;
    int              passes;
    int              drops;
    int              window;
    int              read_errors;
    int              write_errors;
    bit              data_bad;
    bit              harq_bad;
    int              data_done;
    cycle_t          first_time;
    int              writes_pending;
    int              reads_pending;
    bit              notified;
    bit              abort_sent;
    cycle_t          abort_cycle;
    bit              abort_hit;
    bit              withhold;
    bit              completed;
    bit              presented;
    cycle_t          admit_cycle;
    int              weight;
    int              max_passes;
    int              extra_passes;
    int              extra_drops;
    int              grants;
    int              crc_percent;
    int              drop_percent;
    cycle_t          release_cycle;
    cycle_t          notice_cycle;
    int              pass_open;
    bit              flushed;
  } job_model_t;

  // codeword state as seen at the ports
  typedef struct {
    int  job;
    bit  in_flight;
    bit  result_seen;
    bit  publish_seen;
    bit  extrinsic;
    bit  published;
    bit  crc;
    int  pass;
    bit  first_dropped;
    bit  decoded;
    bit  final_seen;
  } cw_model_t;

  typedef struct {
    pass_cmd_t cmd;
    int        job;
    cycle_t    done_due;
    cycle_t    report_due;
    bit        done_sent;
  } detect_t;

  typedef struct {
    cycle_t due;
    int     job;
    cw_t    cw;
  } publish_event_t;

  typedef struct {
    frame_id_t id;
    int        symbols;
    fft_size_e fft_size;
    int        cp_len;
    bit        started;
    cycle_t    start_cycle;
    cycle_t    deadline;
    bit        lost;
    bit        cut;
    bit        orphan;
    bit        swept;
    bit        released;
    int        overflow;
    int        num_sc;
    int        first_slot;
    bit        has_slot;
    bit        flushed;
  } frame_model_t;

  typedef struct {
    int     job;
    int     cw;
    cycle_t ready_cycle;
  } ready_cw_t;

  typedef struct {
    decode_cmd_t cmd;
    cycle_t      due;
    int          job;
    bit          crc_ok;
    bit          harq_written;
    bit          writes_started;
  } pass_t;

  typedef struct {
    int     job;
    cw_t    cw;
    int     pass;
    cycle_t ready_cycle;
  } extra_ready_t;

  typedef struct {
    cycle_t    due;
    int        job;
    dma_done_t done;
  } done_event_t;

  logic clk;
  logic rst_n;
  logic unit_rst_n;
  cycle_t cycle;
  cycle_t watchdog_limit;
  user_cfg_t [NUM_USERS-1:0] users;
  logic job_valid;
  logic job_ready;
  host_job_t job;
  logic abort_valid;
  logic [15:0] abort_tag;
  logic abort_miss;
  frame_event_t frame_event;
  chan_frame_t chan_frame;
  weight_progress_t weight_progress;
  logic weight_release;
  logic sweep_done_valid;
  sweep_done_t sweep_done;
  job_alloc_t [NUM_JOBS-1:0] jobs;
  logic cw_ready_valid;
  cw_ready_t cw_ready;
  logic decode_valid;
  logic decode_ready;
  decode_cmd_t decode;
  logic [NUM_ENGINES-1:0] result_valid;
  logic [NUM_ENGINES-1:0] result_ready;
  decode_result_t [NUM_ENGINES-1:0] result;
  logic dma_done_valid;
  dma_done_t dma_done;
  logic publish_valid;
  publish_t publish;
  cw_soft_t [NUM_CW-1:0] cw_soft;
  logic pass_valid;
  logic pass_ready;
  pass_cmd_t pass;
  logic abort_job_valid;
  job_t abort_job;
  logic compl_valid;
  logic compl_ready;
  completion_t compl;

  // environment state
  job_model_t model[MAX_JOBS];
  int job_count;
  frame_model_t frames[MAX_FRAMES];
  cycle_t symbol_cycles[MAX_FRAMES][$];
  cycle_t sweep_cycles[MAX_FRAMES][$];
  int frame_count;
  int slot_job[NUM_JOBS];
  int offer_queue[$];
  ready_cw_t ready_list[$];
  int report_queue[$];
  pass_t engine_queue[NUM_ENGINES][$];
  done_event_t done_events[$];
  int release_order[$];
  int completions;
  int decode_count;
  cycle_t offer_cycle;
  logic offer_open;
  int edf_checks;
  int released_frames;
  bit env_on;
  bit in_reset;
  int decode_ready_percent;
  int compl_ready_percent;
  int error_percent;
  logic [31:0] random_state;

  // extra passes
  cw_model_t cws[NUM_CW];
  detect_t detect_list[$];
  extra_ready_t extra_ready_list[$];
  publish_event_t publish_events[$];
  int pass_ready_percent;
  int extra_drop_percent;
  int user_weight[NUM_USERS];
  int user_grants[NUM_USERS];
  int undecoded_extra;
  int drr_decisions;
  int grants_checked;
  int ref_deficit[NUM_USERS];
  int ref_position;
  int held_deficit[NUM_USERS];
  int held_position;
  bit held_choice;
  int held_user;
  bit pass_shown;
  int drr_dropped;
  int dropped_user[NUM_USERS];
  bit drr_pending;
  int drr_expected;
  int ring_slot;
  cycle_t last_symbol_cycle;
  int publishes;
  logic pass_done_valid;
  logic start_room;
  pass_cmd_t pass_done;
  bnc_scheduler u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cycle           (cycle),
      .i_watchdog_limit  (watchdog_limit),
      .i_latency_budget  (LATENCY),
      .i_users           (users),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_abort_valid     (abort_valid),
      .i_abort_tag       (abort_tag),
      .o_abort_miss      (abort_miss),
      .i_event           (frame_event),
      .o_start_room      (start_room),
      .i_chan_frame      (chan_frame),
      .i_weight_progress (weight_progress),
      .o_weight_release  (weight_release),
      .i_sweep_done_valid(sweep_done_valid),
      .i_sweep_done      (sweep_done),
      .o_jobs            (jobs),
      .i_cw_ready_valid  (cw_ready_valid),
      .i_cw_ready        (cw_ready),
      .o_decode_valid    (decode_valid),
      .i_decode_ready    (decode_ready),
      .o_decode          (decode),
      .i_result_valid    (result_valid),
      .o_result_ready    (result_ready),
      .i_result          (result),
      .i_dma_done_valid  (dma_done_valid),
      .i_dma_done        (dma_done),
      .i_publish_valid   (publish_valid),
      .i_publish         (publish),
      .o_cw_soft         (cw_soft),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass            (pass),
      .i_pass_done_valid (pass_done_valid),
      .i_pass_done       (pass_done),
      .o_abort_job_valid (abort_job_valid),
      .o_abort_job       (abort_job),
      .o_compl_valid     (compl_valid),
      .i_compl_ready     (compl_ready),
      .o_compl           (compl)
  );

  bnc_watchdog #(
      .LIMIT(60000)
  ) u_watchdog (
      .i_clk (clk),
      .i_kick((compl_valid && compl_ready) || in_reset)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int draw(input int low, input int high);
    return low + int'(next_random() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return draw(0, 99) < percent;
  endfunction

  function automatic int qm(input modulation_e modulation);
    case (modulation)
      MOD_QPSK:  return 2;
      MOD_QAM16: return 4;
      MOD_QAM64: return 6;
      default:   return 8;
    endcase
  endfunction

  function automatic int points(input fft_size_e size);
    return size == FFT_512 ? 512 : (size == FFT_1024 ? 1024 : 2048);
  endfunction

  // jobs
  function automatic int new_job(input int frame, input user_t user, input int num_cw);
    int index;
    index = job_count++;
    model[index] = '{modulation: MOD_QPSK, reason: INVALID_NONE, default: 0};
    model[index].tag = 16'h1000 + index;
    model[index].user = user;
    model[index].frame = frame;
    model[index].num_cw = num_cw;
    model[index].modulation = modulation_e'(draw(0, 3));
    model[index].e_len = qm(model[index].modulation) * draw(20, 3000);
    model[index].harq_combine = chance(50);
    model[index].slot = -1;
    model[index].crc_percent = 80;
    return index;
  endfunction

  function automatic host_job_t job_word(input int index);
    host_job_t word;
    word = '0;
    word.desc.tag = 16'(model[index].tag);
    word.desc.user = model[index].user;
    word.desc.frame_id = frames[model[index].frame].id;
    word.desc.modulation = model[index].modulation;
    word.desc.code = 3'(index % 8);
    word.desc.rv = 2'(index % 4);
    word.desc.new_data = !model[index].harq_combine;
    word.desc.layer_mask = 4'b0001;
    word.desc.pass_weight = 4'(model[index].weight);
    word.desc.max_passes = 4'(model[index].max_passes);
    word.desc.num_cw = 9'(model[index].num_cw);
    word.desc.e_len = 16'(model[index].e_len);
    word.desc.harq_in_addr = 40'h10_0000_0000 + addr_t'(index) * 40'h10_0000;
    word.desc.harq_out_addr = 40'h20_0000_0000 + addr_t'(index) * 40'h10_0000;
    word.desc.out_addr = 40'h30_0000_0000 + addr_t'(index) * 40'h10_0000;
    word.out_beats = 6'(1 + index % 39);
    word.harq_beats = 9'(1 + index % 320);
    word.late = model[index].late;
    word.reason = model[index].reason;
    return word;
  endfunction

  // host side, one offer at a time with random gaps, or held for an offer in a set cycle
  bit offer_hold;
  cycle_t offer_at;

  always @(posedge clk) begin
    if (!rst_n || !env_on) begin
      job_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        int index;
        index = offer_queue.pop_front();
        model[index].offered = 1;
        if (!model[index].immediate) begin
          model[index].admitted = 1;
          model[index].admit_cycle = cycle;
          if (offer_at != 0) room_race_admit = cycle;
          user_weight[model[index].user] = model[index].weight;
        end
        job_valid <= 1'b0;
      end else if (!job_valid && offer_queue.size() != 0 &&
                   (offer_at != 0 ? cycle + 1'b1 == offer_at : !offer_hold && chance(40))) begin
        job_valid <= 1'b1;
        job <= job_word(offer_queue[0]);
      end
    end
  end

  // admitted jobs are found in the job table by frame and user
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (!jobs[slot].valid && slot_job[slot] >= 0) begin
          model[slot_job[slot]].slot = -2;
          slot_job[slot] = -1;
        end
      end
      for (int index = 0; index < job_count; index++) begin
        if (model[index].admitted && model[index].slot == -1) begin
          for (int slot = 0; slot < NUM_JOBS; slot++) begin
            if (jobs[slot].valid && !jobs[slot].stopped && slot_job[slot] < 0 &&
                jobs[slot].frame_id == frames[model[index].frame].id &&
                jobs[slot].user == model[index].user) begin
              model[index].slot = slot;
              model[index].cw_base = int'(jobs[slot].cw_base);
              slot_job[slot] = index;
              for (int number = 0; number < model[index].num_cw; number++) begin
                cws[(model[index].cw_base + number) % NUM_CW] = '{job: index, default: 0};
              end
              if (int'(jobs[slot].num_cw) != model[index].num_cw ||
                  int'(jobs[slot].columns) != model[index].e_len / qm(
                      model[index].modulation
                  )) begin
                $fatal(1, "job table entry %0d holds C %0d columns %0d", slot, jobs[slot].num_cw,
                       jobs[slot].columns);
              end
              check_block(index);
            end
          end
        end
      end
    end
  end

  // a new codeword block never overlaps a block still held
  task automatic check_block(input int index);
    for (int other = 0; other < job_count; other++) begin
      if (other != index && model[other].slot >= 0 && !frames[model[other].frame].released &&
          !(model[other].frame != model[index].frame && frames[model[other].frame].orphan &&
          model[other].completed)) begin
        int offset;
        offset = (model[index].cw_base - model[other].cw_base + NUM_CW) % NUM_CW;
        if (offset < model[other].num_cw ||
            (model[other].cw_base - model[index].cw_base + NUM_CW) % NUM_CW < model[index].num_cw) begin
          $fatal(1, "codeword block of job %0d overlaps job %0d", index, other);
        end
      end
    end
  endtask

  // frames
  function automatic int new_frame(input frame_id_t id, input fft_size_e size, input int symbols);
    int index;
    index = frame_count++;
    frames[index] = '{fft_size: FFT_512, default: 0};
    frames[index].id = id;
    frames[index].fft_size = size;
    frames[index].symbols = symbols;
    frames[index].cp_len = points(size) / 32;
    return index;
  endfunction

  function automatic frame_event_t event_word(input event_kind_e kind, input int frame,
                                              input int symbol, input int overflow);
    frame_event_t word;
    word = '0;
    word.valid = 1'b1;
    word.kind = kind;
    word.cfg.frame_id = frames[frame].id;
    word.cfg.fft_size = frames[frame].fft_size;
    word.cfg.cp_len = 10'(frames[frame].cp_len);
    word.cfg.num_symbols = SYMBOL_W'(frames[frame].symbols);
    word.cfg.num_sc = sc_t'(frames[frame].num_sc);
    word.symbol = SYMBOL_W'(symbol);
    word.overflow_count = 16'(overflow);
    return word;
  endfunction

  task automatic send_event(input event_kind_e kind, input int frame, input int symbol,
                            input int overflow);
    @(negedge clk);
    frame_event <= event_word(kind, frame, symbol, overflow);
    @(posedge clk);
    frame_event <= '0;
  endtask

  task automatic start_frame(input int frame);
    while (job_valid) @(posedge clk);
    send_event(EVENT_FRAME_START, frame, 0, 0);
    frames[frame].started = 1;
    frames[frame].start_cycle = cycle - 1'b1;
    frames[frame].deadline = frames[frame].start_cycle +
        cycle_t'(4 * (frames[frame].symbols + 1) * (points(frames[frame].fft_size) +
        frames[frame].cp_len)) + LATENCY;
    for (int other = 0; other < frame_count; other++) begin
      if (other != frame && !frames[other].started && !frames[other].orphan) begin
        for (int index = 0; index < job_count; index++) begin
          if (model[index].frame == other && model[index].admitted) frames[other].orphan = 1;
        end
      end
    end
  endtask

  // overflow is reported per symbol, here split over the pilot and the last symbol
  task automatic end_frame(input int frame, input int overflow);
    send_event(EVENT_PILOT_DONE, frame, 0, overflow / 2);
    for (int symbol = 1; symbol < frames[frame].symbols; symbol++) send_symbol(frame, symbol, 0);
    send_symbol(frame, frames[frame].symbols, overflow - overflow / 2);
    send_event(EVENT_FRAME_END, frame, frames[frame].symbols, 0);
    frames[frame].overflow = overflow;
  endtask

  // Every data symbol takes the next ring slot. An event is set on the falling
  // edge and cleared after the rising edge that takes it, because Verilator
  // orders the nonblocking writes of one time step by their place in the
  // inlined code, so a clear and the next event's set in one step kept the
  // clear, and of a loop of back-to-back symbols only the first arrived.
  task automatic send_symbol(input int frame, input int symbol, input int overflow);
    frame_event_t word;
    word = event_word(EVENT_SYMBOL_DONE, frame, symbol, overflow);
    word.slot = slot_t'(ring_slot);
    ring_slot = (ring_slot + 1) % NUM_SLOTS;
    @(negedge clk);
    frame_event <= word;
    @(posedge clk);
    frame_event <= '0;
  endtask

  // The count of a cut includes the pilot. A frame cut before its pilot was
  // queued gets no channel report, so it is modelled as a lost estimate.
  task automatic cut_frame(input int frame, input int queued);
    send_event(EVENT_FRAME_CUT, frame, queued, 0);
    frames[frame].cut = 1;
    frames[frame].symbols = queued > 0 ? queued - 1 : 0;
    if (queued == 0) frames[frame].lost = 1;
  endtask

  task automatic report_channel(input int frame, input bit lost);
    chan_frame <= '0;
    chan_frame.valid <= 1'b1;
    chan_frame.cfg.frame_id <= frames[frame].id;
    chan_frame.lost <= lost;
    frames[frame].lost = lost;
    @(posedge clk);
    chan_frame <= '0;
  endtask

  task automatic sweep_frame(input int frame);
    for (int symbol = sweep_cycles[frame].size(); symbol < frames[frame].symbols; symbol++) begin
      sweep_symbol(frame);
    end
    frames[frame].swept = 1;
  endtask

  task automatic sweep_symbol(input int frame);
    sweep_done_valid <= 1'b1;
    sweep_done.frame_id <= frames[frame].id;
    sweep_done.symbol <= SYMBOL_W'(sweep_cycles[frame].size());
    @(posedge clk);
    sweep_done_valid <= 1'b0;
    @(posedge clk);
  endtask


  // data symbols and sweep reports as seen at the ports, for the slot rule
  typedef struct {
    cycle_t when;
    int     slot;
  } symbol_event_t;

  symbol_event_t symbol_log[$];

  always @(posedge clk) begin
    if (rst_n && frame_event.valid && frame_event.kind == EVENT_SYMBOL_DONE) begin
      for (int frame = frame_count - 1; frame >= 0; frame--) begin
        if (frames[frame].id == frame_event.cfg.frame_id && frames[frame].started &&
            !frames[frame].flushed) begin
          symbol_cycles[frame].push_back(cycle);
          if (!frames[frame].has_slot) begin
            frames[frame].first_slot = (int'(frame_event.slot) - int'(frame_event.symbol) + 1 +
                                        NUM_SLOTS) % NUM_SLOTS;
            frames[frame].has_slot = 1;
          end
          break;
        end
      end
      symbol_log.push_back('{when: cycle, slot: int'(frame_event.slot)});
      last_symbol_cycle = cycle;
    end
    if (rst_n && sweep_done_valid) begin
      for (int frame = frame_count - 1; frame >= 0; frame--) begin
        if (frames[frame].id == sweep_done.frame_id && frames[frame].started) begin
          sweep_cycles[frame].push_back(cycle);
          break;
        end
      end
    end
  end

  // fake rate recovery, each job's codewords in index order
  task automatic report_codewords(input int frame);
    for (int index = 0; index < job_count; index++) begin
      if (model[index].frame == frame && model[index].admitted && !model[index].withhold) begin
        for (int cw = 0; cw < model[index].num_cw; cw++) report_queue.push_back(index);
      end
    end
    // shuffle between jobs, keeping each job's order
    for (int step = 0; step < report_queue.size() * 2; step++) begin
      int first;
      int second;
      int value;
      first = draw(0, report_queue.size() - 1);
      second = draw(0, report_queue.size() - 1);
      value = report_queue[first];
      report_queue[first] = report_queue[second];
      report_queue[second] = value;
    end
  endtask

  always @(posedge clk) begin
    int extra_pick;
    cw_ready_valid <= 1'b0;
    extra_pick = -1;
    foreach (detect_list[entry]) begin
      if (extra_pick < 0 && detect_list[entry].done_sent &&
          detect_list[entry].report_due <= cycle) begin
        extra_pick = entry;
      end
    end
    if (rst_n && env_on && extra_pick >= 0) begin
      detect_t entry;
      int index;
      entry = detect_list[extra_pick];
      detect_list.delete(extra_pick);
      index = entry.job;
      // rate recovery reports nothing for a job after its stop notice
      if (!model[index].notified) begin
        bit dropped;
        dropped = chance(extra_drop_percent);
        cw_ready_valid <= 1'b1;
        cw_ready <= '0;
        cw_ready.job <= entry.cmd.job;
        cw_ready.cw <= entry.cmd.cw;
        cw_ready.extra <= 1'b1;
        cw_ready.dropped <= dropped;
        if (dropped) begin
          model[index].pass_open--;
          undecoded_extra--;
          cws[entry.cmd.cw].in_flight = 0;
          if (entry.cmd.pass != 0) begin
            model[index].extra_drops++;
            cws[entry.cmd.cw].final_seen = 1;
          end
        end else begin
          extra_ready_list.push_back('{job: index, cw: entry.cmd.cw, pass: int'(entry.cmd.pass),
                                     ready_cycle: cycle});
        end
      end
    end else if (rst_n && env_on && report_queue.size() != 0 && chance(30)) begin
      int index;
      index = report_queue.pop_front();
      if (model[index].slot >= 0 && !model[index].notified &&
          model[index].reported < model[index].num_cw) begin
        bit dropped;
        bit partial;
        dropped = chance(error_percent + model[index].drop_percent);
        partial = !dropped && chance(error_percent);
        cw_ready_valid <= 1'b1;
        cw_ready <= '0;
        cw_ready.job <= job_t'(model[index].slot);
        cw_ready.cw <= cw_t'((model[index].cw_base + model[index].reported) % NUM_CW);
        cw_ready.dropped <= dropped;
        cw_ready.partial <= partial;
        if (dropped) cws[(model[index].cw_base + model[index].reported) % NUM_CW].first_dropped = 1;
        if (partial) model[index].harq_bad = 1;
        if (!dropped) begin
          ready_list.push_back('{job: index,
                               cw: (model[index].cw_base + model[index].reported) % NUM_CW,
                               ready_cycle: cycle});
        end
        model[index].reported++;
      end
    end
  end

  // A command is judged against the codewords ready when it was first offered.
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_open <= 1'b0;
    end else begin
      if (decode_valid && !offer_open) offer_cycle <= cycle;
      offer_open <= decode_valid && !decode_ready;
    end
  end

  // decode commands, checked against earliest-deadline order
  always @(posedge clk) begin
    if (!rst_n || !env_on) begin
      decode_ready <= 1'b0;
    end else begin
      if (decode_valid && decode_ready) begin
        int index;
        int position;
        int number;
        pass_t new_pass;
        offered = offer_open ? offer_cycle : cycle;
        index = slot_job[decode.job];
        position = -1;
        if (index < 0) $fatal(1, "decode for an unknown job slot %0d", decode.job);
        foreach (extra_ready_list[entry]) begin
          if (extra_ready_list[entry].job == index && extra_ready_list[entry].cw == decode.cw) begin
            position = entry;
          end
        end
        if (position >= 0) begin
          check_extra_decode(index, position);
        end else begin
        foreach (ready_list[entry]) begin
          if (ready_list[entry].job == index && ready_list[entry].cw == int'(decode.cw)) begin
            position = entry;
          end
        end
        if (position < 0) $fatal(1, "decode of codeword %0d that is not ready", decode.cw);
        foreach (ready_list[entry]) begin
          if (!model[ready_list[entry].job].notified &&
              offer_cycle - ready_list[entry].ready_cycle > 12 &&
              ready_list[entry].ready_cycle < offer_cycle &&
              frames[model[ready_list[entry].job].frame].deadline - frames[model[index].frame].deadline >
              32'h8000_0000) begin
            $fatal(1, "codeword of job %0d with an earlier deadline passed over",
                   ready_list[entry].job);
          end
        end
        edf_checks++;
        if (decode.user !== model[index].user || decode.bits !== 4'(qm(
                model[index].modulation
            )) || decode.e_len !== 16'(model[index].e_len) || decode.pass !== '0 ||
                decode.harq_combine !== model[index].harq_combine) begin
          $fatal(1, "decode command fields wrong for job %0d", index);
        end
        number = (int'(decode.cw) - model[index].cw_base + NUM_CW) % NUM_CW;
        if (decode.out_addr !== 40'h30_0000_0000 + addr_t'(index) * 40'h10_0000 +
            addr_t'(number * (1 + index % 39) * 16) ||
            decode.harq_out_addr !== 40'h20_0000_0000 + addr_t'(index) * 40'h10_0000 +
            addr_t'(number * (1 + index % 320) * 16) ||
            decode.harq_in_addr !== 40'h10_0000_0000 + addr_t'(index) * 40'h10_0000 +
            addr_t'(number * (1 + index % 320) * 16)) begin
          $fatal(1, "decode addresses wrong for job %0d codeword %0d", index, number);
        end
        ready_list.delete(position);
        cws[decode.cw].in_flight = 1;
        cws[decode.cw].pass = 0;
        end
        check_publish_bit(index);
        model[index].issued++;
        decode_count++;
        new_pass.cmd = decode;
        new_pass.job = index;
        new_pass.due = cycle + cycle_t'(draw(20, 150));
        new_pass.crc_ok = chance(model[index].crc_percent);
        new_pass.harq_written = !new_pass.crc_ok && !chance(error_percent);
        new_pass.writes_started = 0;
        engine_queue[decode.engine].push_back(new_pass);
        if (model[index].harq_combine) begin
          schedule_done(index, cycle + cycle_t'(draw(2, 10)), 1'b1, 2'd0);
        end
      end
      decode_ready <= chance(decode_ready_percent);
    end
  end

  // a per-codeword pass decode, never ahead of a first pass that waits
  cycle_t offered;

  task automatic check_extra_decode(input int index, input int position);
    extra_ready_t entry;
    int number;
    entry = extra_ready_list[position];
    foreach (ready_list[other]) begin
      if (!model[ready_list[other].job].notified && ready_list[other].ready_cycle + 12 < offered &&
          frames[model[ready_list[other].job].frame].started) begin
        $fatal(1, "per-codeword decode of job %0d ahead of a waiting first pass of job %0d", index,
               ready_list[other].job);
      end
    end
    number = (int'(decode.cw) - model[index].cw_base + NUM_CW) % NUM_CW;
    if (int'(decode.pass) != entry.pass || decode.user !== model[index].user ||
        decode.e_len !== 16'(model[index].e_len) ||
        decode.harq_combine !== model[index].harq_combine ||
        decode.out_addr !== 40'h30_0000_0000 + addr_t'(index) * 40'h10_0000 +
        addr_t'(number * (1 + index % 39) * 16) ||
        decode.harq_in_addr !== 40'h10_0000_0000 + addr_t'(index) * 40'h10_0000 +
        addr_t'(number * (1 + index % 320) * 16)) begin
      $fatal(1, "per-codeword decode fields wrong for job %0d codeword %0d pass %0d", index,
             decode.cw, decode.pass);
    end
    extra_ready_list.delete(position);
    if (!model[index].notified) begin
      model[index].pass_open--;
      undecoded_extra--;
    end
  endtask

  // publish is cleared exactly when the frame's release was due at the offer
  task automatic check_publish_bit(input int index);
    cycle_t release_cycle;
    release_cycle = model[index].release_cycle;
    if (decode.publish && release_cycle != 0 && release_cycle + 4 < offered) begin
      $fatal(1, "decode of job %0d publishes after its release was due", index);
    end
    if (!decode.publish && (release_cycle == 0 || release_cycle > offered)) begin
      $fatal(1, "decode of job %0d without publish before its release (%0d, offer %0d, now %0d, %b)",
             index, release_cycle, offered, cycle, jobs[decode.job].release_due);
    end
  endtask

  task automatic schedule_done(input int index, input cycle_t due, input bit is_read,
                               input logic [1:0] client);
    done_event_t event_entry;
    event_entry.due = due;
    event_entry.job = index;
    event_entry.done = '0;
    event_entry.done.job = job_t'(model[index].slot);
    event_entry.done.user = model[index].user;
    event_entry.done.is_read = is_read;
    event_entry.done.client = client;
    event_entry.done.window = chance(error_percent / 2);
    event_entry.done.error = !event_entry.done.window && chance(error_percent / 2);
    if (!is_read) model[index].writes_pending++;
    else model[index].reads_pending++;
    done_events.push_back(event_entry);
  endtask

  // a job whose publish reports are held until a directed section releases them
  int hold_publish_job;

  // fake decoders, in order per engine, writes may land before or after the result
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    always @(posedge clk) begin
      if (!rst_n || !env_on) begin
        result_valid[engine] <= 1'b0;
      end else begin
        if (result_valid[engine] && result_ready[engine]) begin
          pass_t done_pass;
          done_pass = engine_queue[engine].pop_front();
          model[done_pass.job].results++;
          cws[done_pass.cmd.cw].result_seen = 1;
          cws[done_pass.cmd.cw].extrinsic = result[engine].extrinsic_sent;
          if (!result[engine].dropped) begin
            model[done_pass.job].passes++;
            if (done_pass.cmd.pass != 0) model[done_pass.job].extra_passes++;
            else cws[done_pass.cmd.cw].decoded = 1;
            if (done_pass.crc_ok) cws[done_pass.cmd.cw].crc = 1;
            if (done_pass.crc_ok) model[done_pass.job].crc++;
            if (!done_pass.crc_ok && !done_pass.harq_written) model[done_pass.job].harq_bad = 1;
          end
          result_valid[engine] <= 1'b0;
        end else if (!result_valid[engine] && engine_queue[engine].size() != 0 &&
                     engine_queue[engine][0].due <= cycle &&
                     model[engine_queue[engine][0].job].reads_pending == 0) begin
          pass_t head;
          head = engine_queue[engine][0];
          // writes start just before the result, unless the job was stopped first
          if (!head.writes_started && !model[head.job].notified) begin
            engine_queue[engine][0].writes_started = 1;
            schedule_done(head.job, cycle + cycle_t'(draw(0, 60)) - 5, 1'b0, 2'(engine));
            if (head.harq_written) begin
              schedule_done(head.job, cycle + cycle_t'(draw(0, 60)), 1'b0, 2'(DMA_WRITER_HARQ));
            end
          end
          result_valid[engine] <= 1'b1;
          result[engine] <= '0;
          result[engine].cw <= head.cmd.cw;
          result[engine].job <= head.cmd.job;
          result[engine].engine <= 1'(engine);
          result[engine].crc_ok <= head.crc_ok;
          result[engine].harq_written <= head.harq_written && engine_queue[engine][0].writes_started;
          result[engine].dropped <= !engine_queue[engine][0].writes_started;
          result[engine].data_written <= engine_queue[engine][0].writes_started;
          result[engine].extrinsic_sent <= engine_queue[engine][0].writes_started &&
              head.cmd.publish;
          if (engine_queue[engine][0].writes_started && head.cmd.publish) begin
            publish_events.push_back('{due: head.job == hold_publish_job ? '1 :
                                       cycle + cycle_t'(draw(0, 40)) - 20, job: head.job,
                                       cw: head.cmd.cw});
          end
        end
      end
    end
  end

  // a pass ends at its result, or at its result and publish report together
  always @(posedge clk) begin
    if (rst_n) begin
      for (int cw = 0; cw < NUM_CW; cw++) begin
        if (cws[cw].in_flight && cws[cw].result_seen &&
            (!cws[cw].extrinsic || cws[cw].publish_seen)) begin
          cws[cw].in_flight = 0;
        end
      end
    end
  end

  // remapper reports, dropping the flip once release is due or the job stopped
  cw_t flip_cw;
  int flip_check;
  bit flip_expected;
  logic flip_version;
  cw_soft_t flip_before;

  always @(posedge clk) begin
    publish_valid <= 1'b0;
    if (!rst_n || in_reset) flip_check = 0;
    if (flip_check == 1) begin
      if (flip_expected && cw_soft[flip_cw] !== {SOFT_PUBLISHED, flip_version} &&
          cw_soft[flip_cw].state !== SOFT_ABORTED) begin
        $fatal(1, "codeword %0d not published after its flip", flip_cw);
      end
      // a job that stops before its report is not published, and its notice follows
      if (flip_expected && cw_soft[flip_cw].state === SOFT_ABORTED &&
          !model[cws[flip_cw].job].notified) begin
        notice_waits.push_back('{job: cws[flip_cw].job, due: cycle + 40});
      end
      if (!flip_expected && cw_soft[flip_cw] !== flip_before &&
          cw_soft[flip_cw].state !== SOFT_ABORTED) begin
        $fatal(1, "codeword %0d changed by a dropped flip", flip_cw);
      end
    end
    if (flip_check > 0) flip_check--;
    if (rst_n && env_on) begin
      int pick;
      pick = -1;
      foreach (publish_events[entry]) begin
        if (pick < 0 && publish_events[entry].due <= cycle) pick = entry;
      end
      if (pick >= 0) begin
        publish_event_t entry;
        int index;
        bit flipped;
        entry = publish_events[pick];
        publish_events.delete(pick);
        index = entry.job;
        flipped = model[index].slot >= 0 && !jobs[model[index].slot].release_due &&
            cw_soft[entry.cw].state != SOFT_ABORTED && !model[index].notified;
        publish_valid <= 1'b1;
        publish.cw <= entry.cw;
        publish.job <= job_t'(model[index].slot);
        publish.version <= !cw_soft[entry.cw].version;
        publish.flipped <= flipped;
        cws[entry.cw].publish_seen = 1;
        cws[entry.cw].published = flipped;
        publishes++;
        flip_cw = entry.cw;
        flip_check = 2;
        flip_expected = flipped;
        flip_before = cw_soft[entry.cw];
        flip_version = !cw_soft[entry.cw].version;
      end
    end
  end

  // codewords found aborted before their job's stop notice
  typedef struct {
    int     job;
    cycle_t due;
  } notice_wait_t;

  notice_wait_t notice_waits[$];

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      notice_waits.delete();
    end else begin
      for (int entry = notice_waits.size() - 1; entry >= 0; entry--) begin
        if (model[notice_waits[entry].job].notified) begin
          notice_waits.delete(entry);
        end else if (cycle > notice_waits[entry].due) begin
          $fatal(1, "codeword of job %0d aborted without a stop notice", notice_waits[entry].job);
        end
      end
    end
  end

  // release due as seen by each job, and the states of a stopped job's codewords
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (slot_job[slot] >= 0 && jobs[slot].release_due && model[slot_job[slot]].release_cycle == 0) begin
          model[slot_job[slot]].release_cycle = cycle;
        end
        if (slot_job[slot] >= 0 && model[slot_job[slot]].notice_cycle != 0 &&
            cycle == model[slot_job[slot]].notice_cycle + 2) begin
          for (int number = 0; number < model[slot_job[slot]].num_cw; number++) begin
            int cw;
            cw = (model[slot_job[slot]].cw_base + number) % NUM_CW;
            if (cw_soft[cw].state !== SOFT_ABORTED) begin
              $fatal(1, "codeword %0d of stopped job %0d not aborted", cw, slot_job[slot]);
            end
          end
        end
      end
    end
  end

  // detector, one pass at a time, with the legality of every grant checked
  bit pass_offered;
  bit pass_offer_release;
  bit pass_offer_stopped;
  int race_job;
  cycle_t race_report_cycle;
  cycle_t race_retry_cycle;

  logic [NUM_JOBS-1:0] release_due_last;
  logic [NUM_JOBS-1:0] release_due_before;

  always @(posedge clk) begin
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      release_due_before[slot] = release_due_last[slot];
      release_due_last[slot] = jobs[slot].release_due;
    end
    if (!rst_n || !env_on) begin
      pass_ready <= 1'b0;
      pass_offered = 0;
    end else begin
      // The grant is made in the cycle before the pass is first offered, and is
      // judged by the release flag of that cycle.
      if (pass_valid && !pass_offered) begin
        pass_offered = 1;
        pass_offer_release = release_due_before[pass.job];
        check_offer();
      end
      if (pass_valid && pass_ready) begin
        check_grant();
        pass_offered = 0;
      end
      pass_ready <= chance(pass_ready_percent);
    end
  end

  // An abort ends its job in the cycle it arrives, and a grant is held on o_pass
  // from the next cycle, so a pass of the job first offered later was granted
  // after the abort. A pass granted before the stop notice may still be taken.
  task automatic check_offer();
    int index;
    index = slot_job[pass.job];
    pass_offer_stopped = index >= 0 && model[index].notified;
    if (index >= 0 && model[index].abort_hit && cycle > model[index].abort_cycle + 1'b1) begin
      $fatal(1, "pass %0d of codeword %0d offered at %0d after job %0d was aborted at %0d",
             pass.pass, pass.cw, cycle, index, model[index].abort_cycle);
    end
    if (index >= 0 && frames[model[index].frame].released) begin
      $fatal(1, "pass of job %0d granted after its frame's weights were released", index);
    end
    if (index >= 0 && index == race_job && pass.pass == '0 && race_retry_cycle == 0) begin
      race_retry_cycle = cycle;
    end
    if (index >= 0) check_slot_rule(index, cycle - 1'b1);
    if (index >= 0 && room_race_admit != 0 && int'(model[index].user) == room_race_user &&
        cycle - 1'b1 > room_race_admit) begin
      rule_failed($sformatf("pass of user %0d granted in cycle %0d after its job admitted in cycle %0d left no room",
                            room_race_user, cycle - 1'b1, room_race_admit));
    end
    if (index >= 0 && int'(model[index].user) == room_race_user) room_race_grants++;
  endtask

  // The slot rule for a grant made in cycle grant: the fixed bound plus the
  // sweep's catch-up charge from the symbols received and swept before it,
  // within the slots that remain, and no data symbol in the four cycles before.
  int catchup_grants;
  int room_race_user;
  cycle_t room_race_admit;
  int room_race_grants;

  function automatic int catchup_at(input cycle_t grant);
    int backlog;
    backlog = 0;
    for (int frame = 0; frame < frame_count; frame++) begin
      if (frames[frame].started && !frames[frame].lost && !frames[frame].released &&
          !frames[frame].flushed &&
          frames[frame].start_cycle < grant) begin
        int received;
        int swept;
        received = 0;
        swept = 0;
        for (int entry = 0; entry < symbol_cycles[frame].size(); entry++) begin
          if (symbol_cycles[frame][entry] < grant) received++;
        end
        for (int entry = 0; entry < sweep_cycles[frame].size(); entry++) begin
          if (sweep_cycles[frame][entry] < grant) swept++;
        end
        if (received > frames[frame].symbols) received = frames[frame].symbols;
        if (received > swept) backlog += frames[frame].num_sc * (received - swept);
      end
    end
    return backlog > 1600 ? (backlog - 1600 + 511) / 512 : 0;
  endfunction

  task automatic check_slot_rule(input int index, input cycle_t grant);
    int frame;
    int columns;
    int needed;
    int left;
    int charge;
    int next_slot;
    cycle_t latest;
    bit settling;
    frame = model[index].frame;
    columns = model[index].e_len / qm(model[index].modulation);
    needed = (4 * columns + 3328 + 2047) / 2048 + 1;
    next_slot = -1;
    latest = 0;
    settling = 0;
    foreach (symbol_log[entry]) begin
      if (symbol_log[entry].when < grant) begin
        latest = symbol_log[entry].when;
        next_slot = (symbol_log[entry].slot + 1) % NUM_SLOTS;
        if (grant - latest <= 4) settling = 1;
      end
    end
    left = 31;
    if (symbol_cycles[frame].size() != 0 && symbol_cycles[frame][0] < grant) begin
      left = (frames[frame].first_slot - next_slot + NUM_SLOTS) % NUM_SLOTS;
    end
    charge = catchup_at(grant);
    if (charge != 0) catchup_grants++;
    if (needed + charge > left) begin
      rule_failed($sformatf("pass of job %0d granted in cycle %0d with %0d slots left, %0d needed and a catch-up charge of %0d",
                            index, grant, left, needed, charge));
    end
    if (settling) begin
      rule_failed($sformatf("pass of job %0d granted in cycle %0d, within four cycles of a data symbol at %0d",
                            index, grant, latest));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && cw_ready_valid && !cw_ready.extra && race_job >= 0 &&
        slot_job[cw_ready.job] == race_job) begin
      race_report_cycle = cycle;
    end
  end

  task automatic check_grant();
    int index;
    cw_model_t entry;
    detect_t detection;
    index = slot_job[pass.job];
    if (index < 0) $fatal(1, "pass for an unknown job slot %0d", pass.job);
    entry = cws[pass.cw];
    if (entry.job != index) $fatal(1, "pass for codeword %0d outside job %0d", pass.cw, index);
    if (pass_offer_release) $fatal(1, "pass granted to job %0d with its release due", index);
    if (pass_offer_stopped) $fatal(1, "pass granted to stopped job %0d", index);
    if (entry.in_flight) $fatal(1, "pass granted to codeword %0d with a pass in flight", pass.cw);
    if (pass.pass == '0) begin
      if (!entry.first_dropped || entry.decoded) begin
        $fatal(1, "retry of codeword %0d that was not dropped", pass.cw);
      end
    end else begin
      if (!entry.published || entry.crc || int'(pass.pass) != entry.pass + 1 ||
          int'(pass.pass) >= model[index].max_passes || model[index].weight == 0) begin
        $fatal(1, "extra pass %0d of codeword %0d not eligible: published %0d crc %0d pass %0d",
               pass.pass, pass.cw, entry.published, entry.crc, entry.pass);
      end
      if (drr_expected != int'(model[index].user)) begin
        $fatal(1, "extra pass for user %0d, round robin granted %0d", model[index].user,
               drr_expected);
      end
      user_grants[model[index].user]++;
      drr_expected = -1;
    end
    cws[pass.cw].in_flight = 1;
    cws[pass.cw].pass = int'(pass.pass);
    cws[pass.cw].result_seen = 0;
    cws[pass.cw].publish_seen = 0;
    cws[pass.cw].published = 0;
    model[index].grants++;
    grants_checked++;

    // a pass taken after its job's stop notice is never decoded, and the notice
    // already cleared the job's open passes
    if (!model[index].notified) begin
      model[index].pass_open++;
      undecoded_extra++;
    end
    if (undecoded_extra > NUM_ENGINES) begin
      $fatal(1, "%0d per-codeword passes without a decode", undecoded_extra);
    end
    detection.cmd = pass;
    detection.job = index;
    detection.done_due = cycle + cycle_t'(draw(10, 120));
    detection.report_due = detection.done_due + cycle_t'(draw(1, 30));
    detection.done_sent = 0;
    detect_list.push_back(detection);
  endtask

  // A broken admission or publish rule stops the run, or with +keep_going is
  // listed and counted, and the run fails at its end.
  bit keep_going;
  int rule_errors;

  function automatic void rule_failed(input string text);
    if (!keep_going) $fatal(1, "%s", text);
    $display("RULE FAILED at %0d: %s", cycle, text);
    rule_errors++;
  endfunction

  // pages counted against each user's quota, kept for the last ROOM_LAG cycles
  localparam int ROOM_LAG = 12;

  int pages_held[MAX_JOBS];
  bit pages_stopped[MAX_JOBS];
  int user_held[NUM_USERS];
  int held_history[NUM_USERS][$];
  bit pass_counted;
  int room_checks;

  function automatic int job_pages(input int index);
    int columns;
    columns = model[index].e_len / qm(model[index].modulation);
    return ((columns + 15) / 16 * qm(model[index].modulation) + 31) / 32;
  endfunction

  // n_max for a grant made in cycle grant: jobs admitted before it whose slot is still held
  function automatic int largest_pages(input int user, input cycle_t grant);
    int largest;
    largest = 0;
    for (int index = 0; index < job_count; index++) begin
      if (model[index].admitted && !model[index].flushed && model[index].admit_cycle < grant &&
          model[index].slot != -2 && int'(model[index].user) == user &&
          job_pages(index) > largest) begin
        largest = job_pages(index);
      end
    end
    return largest;
  endfunction

  function automatic void count_pages(input int index, input int pages);
    if (index >= 0 && !pages_stopped[index]) begin
      pages_held[index] += pages;
      user_held[model[index].user] += pages;
    end
  endfunction

  // Every pass, extra or retry, needs room: the fewest pages counted while the
  // decision was made, plus the user's largest codeword, within QUOTA.
  task automatic check_room();
    int index;
    int user;
    int fewest;
    index  = slot_job[pass.job];
    user   = int'(model[index].user);
    fewest = 1 << 30;
    foreach (held_history[user][entry]) begin
      if (held_history[user][entry] < fewest) fewest = held_history[user][entry];
    end
    if (!users[user].enable || fewest + largest_pages(user, cycle - 1'b1) > int'(users[user].quota)) begin
      rule_failed($sformatf("pass of codeword %0d granted to user %0d without quota room: %0d held, %0d each, QUOTA %0d",
                            pass.cw, user, fewest, largest_pages(user, cycle - 1'b1), users[user].quota));
    end
    room_checks++;
  endtask

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      foreach (pages_held[index]) pages_held[index] = 0;
      foreach (user_held[user]) user_held[user] = 0;
      foreach (held_history[user]) held_history[user].delete();
      pass_counted = 0;
    end else begin
      foreach (held_history[user]) begin
        held_history[user].push_back(user_held[user]);
        if (held_history[user].size() > ROOM_LAG) void'(held_history[user].pop_front());
      end
      if (pass_valid && !pass_counted) begin
        check_room();
        count_pages(slot_job[pass.job], job_pages(slot_job[pass.job]));
        pass_counted = 1;
      end
      if (pass_valid && pass_ready) pass_counted = 0;
      if (cw_ready_valid && slot_job[cw_ready.job] >= 0) begin
        if (!cw_ready.extra && !cw_ready.dropped) begin
          count_pages(slot_job[cw_ready.job], job_pages(slot_job[cw_ready.job]));
        end
        if (cw_ready.extra && cw_ready.dropped) begin
          count_pages(slot_job[cw_ready.job], -job_pages(slot_job[cw_ready.job]));
        end
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (result_valid[engine] && result_ready[engine] && slot_job[result[engine].job] >= 0) begin
          count_pages(slot_job[result[engine].job], -job_pages(slot_job[result[engine].job]));
        end
      end
      if (abort_job_valid && slot_job[abort_job] >= 0) begin
        count_pages(slot_job[abort_job], -pages_held[slot_job[abort_job]]);
        pages_stopped[slot_job[abort_job]] = 1;
      end
    end
  end

  always @(posedge clk) begin
    pass_done_valid <= 1'b0;
    if (rst_n && env_on) begin
      foreach (detect_list[entry]) begin
        if (!pass_done_valid && !detect_list[entry].done_sent &&
            detect_list[entry].done_due <= cycle) begin
          pass_done_valid <= 1'b1;
          pass_done <= detect_list[entry].cmd;
          detect_list[entry].done_sent = 1;
          break;
        end
      end
    end
  end

  // Deficit round robin reference, fed the candidates of each decision. The
  // choice is held and becomes the reference state only when its pass is
  // offered, because a decision dropped at its commit step changes nothing.
  function automatic int reference_grant(input logic [NUM_USERS-1:0] candidate,
                                         input logic [NUM_USERS-1:0][3:0] weight);
    bit any;
    any = 0;
    held_deficit = ref_deficit;
    held_position = ref_position;
    for (int user = 0; user < NUM_USERS; user++) begin
      if (candidate[user] && weight[user] != 0) any = 1;
    end
    if (!any) return -1;
    forever begin
      int user;
      user = held_position;
      held_position = (held_position + 1) % NUM_USERS;
      if (!candidate[user]) begin
        held_deficit[user] = 0;
      end else begin
        held_deficit[user] += int'(weight[user]);
        if (held_deficit[user] >= 16) begin
          held_deficit[user] -= 16;
          return user;
        end
      end
    end
  endfunction

  // deficits and position of the design against the reference at every start
  function automatic void check_drr_state();
    bit same;
    same = int'(u_dut.u_pass_control.u_pass_select.u_drr.position_r) == ref_position;
    for (int user = 0; user < NUM_USERS; user++) begin
      same &= int'(u_dut.u_pass_control.u_pass_select.u_drr.deficit_r[user]) == ref_deficit[user];
    end
    if (!same) begin
      string seen;
      string expected;
      seen = "";
      expected = "";
      for (int user = 0; user < NUM_USERS; user++) begin
        seen = {seen, $sformatf(" %0d", u_dut.u_pass_control.u_pass_select.u_drr.deficit_r[user])};
        expected = {expected, $sformatf(" %0d", ref_deficit[user])};
      end
      rule_failed($sformatf("round robin position %0d and deficits%s, reference %0d and%s",
                            u_dut.u_pass_control.u_pass_select.u_drr.position_r, seen, ref_position,
                            expected));
      // follow the design so that one difference is reported once
      ref_position = int'(u_dut.u_pass_control.u_pass_select.u_drr.position_r);
      for (int user = 0; user < NUM_USERS; user++) begin
        ref_deficit[user] = int'(u_dut.u_pass_control.u_pass_select.u_drr.deficit_r[user]);
      end
    end
  endfunction

  int drr_reference;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_pass_control.u_pass_select.u_drr.o_done) begin
        if (!drr_pending) $fatal(1, "round robin decision without a start");
        if (u_dut.u_pass_control.u_pass_select.u_drr.o_granted !== (drr_reference >= 0) ||
            (drr_reference >= 0 &&
            int'(u_dut.u_pass_control.u_pass_select.u_drr.o_user) != drr_reference)) begin
          $fatal(1, "round robin granted %0d/%0d, reference %0d",
                 u_dut.u_pass_control.u_pass_select.u_drr.o_granted,
                 u_dut.u_pass_control.u_pass_select.u_drr.o_user, drr_reference);
        end
        drr_pending = 0;
        drr_decisions++;
        if (drr_reference >= 0) drr_expected = drr_reference;
      end
      if (pass_valid && !pass_shown && pass.pass != '0) begin
        if (!held_choice) $fatal(1, "extra pass offered without a round robin choice");
        ref_deficit = held_deficit;
        ref_position = held_position;
        held_choice = 0;
      end
      pass_shown = pass_valid && !pass_ready;
      if (u_dut.u_pass_control.u_pass_select.drr_start) begin
        logic [NUM_USERS-1:0] candidate;
        logic [NUM_USERS-1:0][3:0] weight;
        candidate = u_dut.u_pass_control.u_pass_select.candidate;
        weight = u_dut.u_pass_control.weight_r;
        for (int user = 0; user < NUM_USERS; user++) begin
          if (candidate[user] && int'(weight[user]) != user_weight[user]) begin
            $fatal(1, "user %0d round robin weight %0d, newest job's %0d", user, weight[user],
                   user_weight[user]);
          end
        end
        if (held_choice) begin
          drr_dropped++;
          dropped_user[held_user]++;
        end
        check_drr_state();
        drr_reference = reference_grant(candidate, weight);
        held_choice = drr_reference >= 0;
        held_user = drr_reference;
        drr_pending = 1;
      end
    end
  end

  // dma completions, one per cycle, in due order
  always @(posedge clk) begin
    dma_done_valid <= 1'b0;
    if (rst_n && env_on) begin
      int pick;
      pick = -1;
      foreach (done_events[entry]) begin
        if (done_events[entry].due <= cycle && pick < 0) pick = entry;
      end
      if (pick >= 0) begin
        done_event_t entry;
        int index;
        entry = done_events[pick];
        done_events.delete(pick);
        index = entry.job;
        dma_done_valid <= 1'b1;
        dma_done <= entry.done;
        if (entry.done.window) model[index].window++;
        if (entry.done.is_read) begin
          model[index].reads_pending--;
          if (entry.done.error) model[index].read_errors++;
          if (entry.done.error || entry.done.window) model[index].harq_bad = 1;
        end else begin
          model[index].writes_pending--;
          if (entry.done.error) model[index].write_errors++;
          if (entry.done.client == 2'(DMA_WRITER_HARQ)) begin
            if (entry.done.error || entry.done.window) model[index].harq_bad = 1;
          end else begin
            if (entry.done.error || entry.done.window) model[index].data_bad = 1;
            model[index].data_done++;
            if (model[index].data_done == model[index].num_cw) model[index].first_time = cycle + 1;
          end
        end
      end
    end
  end

  // stop notifications
  always @(posedge clk) begin
    if (rst_n && abort_job_valid) begin
      int index;
      index = slot_job[abort_job];
      if (index < 0) $fatal(1, "stop notice for an empty slot %0d", abort_job);
      model[index].notified = 1;
      model[index].notice_cycle = cycle;
      undecoded_extra -= model[index].pass_open;
      model[index].pass_open = 0;
    end
  end

  // completions against the model
  function automatic status_e expected_status(input int index, input bit watchdog);
    bit input_error;
    int frame;
    frame = model[index].frame;
    input_error = frames[frame].cut || frames[frame].lost || frames[frame].orphan ||
        frames[frame].overflow != 0;
    if (model[index].abort_hit) return STATUS_ABORT;
    if (watchdog) return STATUS_WATCHDOG;
    if (input_error) return STATUS_INPUT_ERROR;
    if (model[index].window != 0) return STATUS_WINDOW;
    if (model[index].read_errors != 0 || model[index].write_errors != 0) return STATUS_AXI_ERROR;
    if (model[index].drops != 0) return STATUS_QUOTA;
    if (model[index].crc != model[index].num_cw) return STATUS_DECODE_FAIL;
    return STATUS_OK;
  endfunction

  // drops are counted for extra passes and for codewords left without any decode
  function automatic int job_drops(input int index);
    int count;
    count = model[index].extra_drops;
    for (int number = 0; number < model[index].num_cw; number++) begin
      cw_model_t entry;
      entry = cws[(model[index].cw_base + number) % NUM_CW];
      if (entry.first_dropped) count++;
    end
    return count;
  endfunction

  function automatic bit all_decoded(input int index);
    for (int number = 0; number < model[index].num_cw; number++) begin
      if (!cws[(model[index].cw_base + number) % NUM_CW].decoded) return 0;
    end
    return 1;
  endfunction

  function automatic bit fields_match(input int index, input bit watchdog);
    bit same;
    model[index].drops = job_drops(index);
    if (!all_decoded(index)) model[index].harq_bad = 1;
    same = compl.status === expected_status(index, watchdog);
    same &= int'(compl.crc_pass) == model[index].crc;
    same &= int'(compl.decode_fail) == model[index].num_cw - model[index].crc;
    same &= int'(compl.passes) == model[index].passes;
    same &= int'(compl.drop_count) == model[index].drops;
    same &= int'(compl.window_count) == model[index].window;
    same &= int'(compl.read_error_count) == model[index].read_errors;
    same &= int'(compl.write_error_count) == model[index].write_errors;
    same &= int'(compl.overflow_count) == frames[model[index].frame].overflow;
    same &= compl.harq_valid === !model[index].harq_bad;
    same &= compl.data_valid === (!model[index].data_bad && all_decoded(index));
    same &= int'(compl.extra_passes) == model[index].extra_passes;
    same &= compl.first_pass_time === model[index].first_time;
    same &= compl.frame_id === frames[model[index].frame].id;
    same &= compl.user === model[index].user;
    same &= int'(compl.num_cw) == model[index].num_cw;
    return same;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !env_on) begin
      compl_ready <= 1'b0;
    end else begin
      if (compl_valid) begin
        int index;
        index = int'(compl.tag) - 16'h1000;
        if (index < 0 || index >= job_count) $fatal(1, "completion with unknown tag %h", compl.tag);
        model[index].presented = 1;
      end
      if (compl_valid && compl_ready) begin
        int index;
        bit watchdog;
        index = int'(compl.tag) - 16'h1000;
        if (model[index].completed) $fatal(1, "second completion for job %0d", index);
        model[index].completed = 1;
        completions++;
        if (model[index].immediate) begin
          if (compl.status !== (model[index].late ? STATUS_LATE : STATUS_INVALID) ||
              compl.invalid_reason !== (model[index].late ? INVALID_NONE : model[index].reason) ||
              int'(compl.num_cw) != model[index].num_cw || compl.crc_pass !== '0 ||
              compl.passes !== '0 || compl.data_valid !== 1'b0 || compl.harq_valid !== 1'b0) begin
            $fatal(1, "immediate completion of job %0d wrong: status %0d", index, compl.status);
          end
        end else begin
          watchdog = compl.status == STATUS_WATCHDOG;
          if (watchdog && (watchdog_limit == '0 ||
              compl.done_time - model[index].admit_cycle < watchdog_limit ||
              compl.done_time - model[index].admit_cycle > watchdog_limit + 40)) begin
            $fatal(1, "watchdog of job %0d at %0d cycles", index,
                   compl.done_time - model[index].admit_cycle);
          end
          if (model[index].writes_pending != 0) begin
            $fatal(1, "job %0d completed with %0d writes unanswered", index,
                   model[index].writes_pending);
          end
          if (model[index].issued != model[index].results) begin
            $fatal(1, "job %0d completed with a pass in flight", index);
          end
          foreach (detect_list[entry]) begin
            if (detect_list[entry].job == index && !detect_list[entry].done_sent) begin
              $fatal(1, "job %0d completed with a pass in detection", index);
            end
          end
          if (!model[index].notified) begin
            for (int number = 0; number < model[index].num_cw; number++) begin
              if (cws[(model[index].cw_base + number) % NUM_CW].in_flight) begin
                $fatal(1, "job %0d completed with codeword %0d in flight", index, number);
              end
            end
          end
          if (!fields_match(index, watchdog)) begin
            $display("overflow %0d/%0d frame %0d/%0d user %0d/%0d cw %0d/%0d",
                     compl.overflow_count, frames[model[index].frame].overflow, compl.frame_id,
                     frames[model[index].frame].id, compl.user, model[index].user, compl.num_cw,
                     model[index].num_cw);
            $fatal(
                1,
                "job %0d: status %0d/%0d crc %0d/%0d passes %0d/%0d extra %0d/%0d drops %0d/%0d window %0d/%0d errors %0d,%0d/%0d,%0d harq %b data %b first %0d/%0d",
                index, compl.status, expected_status(index, watchdog), compl.crc_pass,
                model[index].crc, compl.passes, model[index].passes, compl.extra_passes,
                model[index].extra_passes, compl.drop_count,
                model[index].drops, compl.window_count, model[index].window, compl.read_error_count,
                compl.write_error_count, model[index].read_errors, model[index].write_errors,
                compl.harq_valid, compl.data_valid, compl.first_pass_time, model[index].first_time);
          end
          if (compl.status == STATUS_ABORT && compl.done_time !== model[index].abort_cycle) begin
            $fatal(1, "abort of job %0d decided at %0d, sent at %0d", index, compl.done_time,
                   model[index].abort_cycle);
          end
        end
      end
      compl_ready <= chance(compl_ready_percent);
    end
  end

  // aborts, judged by the miss pulse in the cycle after the abort
  int abort_index;
  bit abort_check;
  int abort_check_job;
  cycle_t abort_check_cycle;

  task automatic abort(input int index);
    while (abort_valid) @(posedge clk);
    abort_valid <= 1'b1;
    abort_tag   <= 16'(model[index].tag);
    abort_index = index;
    model[index].abort_sent = 1;
    @(posedge clk);
    abort_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_check = 0;
    end else begin
      if (abort_check) begin
        if (!abort_miss) begin
          model[abort_check_job].abort_hit   = 1;
          model[abort_check_job].abort_cycle = abort_check_cycle;
        end
        abort_check = 0;
      end
      if (abort_valid) begin
        abort_check = 1;
        abort_check_job = abort_index;
        abort_check_cycle = cycle;
      end
    end
  end

  // Weight release in frame order after the sweep and after every job's
  // completion is formed. The release can come in the cycle the completion is
  // first offered, so the job table's stop flag is read as well.
  always @(posedge clk) begin
    if (rst_n && weight_release) begin
      int frame;
      frame = -1;
      for (int index = 0; index < frame_count && frame < 0; index++) begin
        if (frames[index].started && !frames[index].lost && !frames[index].released) frame = index;
      end
      if (frame < 0) $fatal(1, "weight release with no frame to release");
      if (!frames[frame].swept) $fatal(1, "frame %0d released before its sweep", frame);
      // Weights go before the completions, once no pass of the frame is in
      // detection or held on o_pass. A later grant fails in check_offer.
      foreach (detect_list[entry]) begin
        if (!detect_list[entry].done_sent && detect_list[entry].job >= 0 &&
            model[detect_list[entry].job].frame == frame) begin
          $fatal(1, "weights of frame %0d released with a pass of job %0d in detection", frame,
                 detect_list[entry].job);
        end
      end
      if (pass_valid && slot_job[pass.job] >= 0 && model[slot_job[pass.job]].frame == frame) begin
        $fatal(1, "weights of frame %0d released with a pass held on o_pass", frame);
      end
      // the pulse comes a cycle after the weights were given up, with the release already due
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (jobs[slot].valid && slot_job[slot] >= 0 && model[slot_job[slot]].frame == frame &&
            !jobs[slot].release_due) begin
          $fatal(1, "weights of frame %0d released while slot %0d shows no release due", frame, slot);
        end
      end
      frames[frame].released = 1;
      released_frames++;
    end
  end

  // a record leaves only after the completion of every job of it was formed
  always @(posedge clk) begin
    if (rst_n && u_dut.u_frame_table.o_retire) begin
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (u_dut.valid_r[slot] && u_dut.record_r[slot] == u_dut.u_frame_table.o_retire_record &&
            !jobs[slot].stopped) begin
          $fatal(1, "record %0d released before the completion of slot %0d was formed",
                 u_dut.u_frame_table.o_retire_record, slot);
        end
      end
    end
  end

  // the unit registers its reset
  always @(posedge clk) unit_rst_n <= rst_n;

  always @(posedge clk) begin
    if (!unit_rst_n && (job_ready || decode_valid || compl_valid || result_ready != '0 ||
        weight_release || abort_job_valid)) begin
      $fatal(1, "scheduler active in reset");
    end
  end

  // helpers
  task automatic section(input string name);
    $display("%0d: %s", cycle, name);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_admitted(input int frame);
    int guard;
    guard = 0;
    forever begin
      bit pending;
      pending = offer_queue.size() != 0 || job_valid;
      for (int index = 0; index < job_count; index++) begin
        if (model[index].frame == frame && model[index].admitted && model[index].slot == -1) begin
          pending = 1;
        end
      end
      if (!pending) break;
      @(posedge clk);
      if (++guard > 20000) $fatal(1, "jobs of frame %0d not admitted", frame);
    end
  endtask

  task automatic wait_completions(input int limit);
    int guard;
    guard = 0;
    forever begin
      bit pending;
      pending = 0;
      for (int index = 0; index < job_count; index++) begin
        if (model[index].offered && !model[index].completed) pending = 1;
      end
      if (!pending && offer_queue.size() == 0 && !job_valid) break;
      @(posedge clk);
      if (++guard > limit) $fatal(1, "completions missing after %0d cycles", limit);
    end
  endtask

  function automatic bit frame_completed(input int frame);
    for (int index = 0; index < job_count; index++) begin
      if (model[index].frame == frame && model[index].offered && !model[index].completed) return 0;
    end
    return 1;
  endfunction

  task automatic run_frame(input int frame, input int overflow);
    start_frame(frame);
    wait_cycles(20);
    report_channel(frame, 1'b0);
    report_codewords(frame);
    end_frame(frame, overflow);
  endtask

  task automatic reset_all(input int cycles);
    in_reset = 1;
    env_on = 0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    offer_queue.delete();
    ready_list.delete();
    report_queue.delete();
    done_events.delete();
    for (int engine = 0; engine < NUM_ENGINES; engine++) engine_queue[engine].delete();
    detect_list.delete();
    extra_ready_list.delete();
    flip_check = 0;
    publish_events.delete();
    undecoded_extra = 0;
    drr_pending = 0;
    drr_expected = -1;
    held_choice = 0;
    pass_shown = 0;
    ref_position = 0;
    ring_slot = 0;
    for (int user = 0; user < NUM_USERS; user++) ref_deficit[user] = 0;
    for (int cw = 0; cw < NUM_CW; cw++) cws[cw] = '{job: -1, default: 0};
    for (int slot = 0; slot < NUM_JOBS; slot++) slot_job[slot] = -1;
    for (int index = 0; index < job_count; index++) model[index].completed = 1;
    for (int index = 0; index < job_count; index++) model[index].flushed = 1;
    for (int index = 0; index < frame_count; index++) frames[index].released = 1;
    for (int index = 0; index < frame_count; index++) frames[index].flushed = 1;
    symbol_log.delete();
    offer_at = 0;
    offer_hold = 0;
    room_race_admit = 0;
    frame_event = '0;
    chan_frame = '0;
    sweep_done_valid = 1'b0;
    abort_valid = 1'b0;
    #0.5 rst_n = 1'b1;
    in_reset = 0;
    env_on   = 1;
  endtask

  task automatic check_released();
    for (int index = 0; index < frame_count; index++) begin
      if (frames[index].started && !frames[index].lost && !frames[index].released) begin
        $fatal(1, "frame %0d never released", index);
      end
    end
  endtask

  // every job of the frame leaves the job table once the frame's record is released
  task automatic check_records_left(input int frame);
    int guard;
    guard = 0;
    forever begin
      bit held;
      held = 0;
      for (int index = 0; index < job_count; index++) begin
        if (model[index].frame == frame && model[index].admitted && model[index].slot != -2) held = 1;
      end
      if (!held) break;
      @(posedge clk);
      if (++guard > 200) $fatal(1, "record of frame %0d not released", frame);
    end
  endtask

  // a job whose codewords keep failing, for passes beyond the first
  function automatic int extra_job(input int frame, input user_t user, input int num_cw,
                                   input int weight, input int max_passes);
    int index;
    index = new_job(frame, user, num_cw);
    model[index].modulation = MOD_QPSK;
    model[index].e_len = 2 * 100;
    model[index].weight = weight;
    model[index].max_passes = max_passes;
    model[index].crc_percent = 0;
    return index;
  endfunction

  task automatic open_users(input int quota);
    for (int user = 0; user < NUM_USERS; user++) begin
      users[user].enable = 1'b1;
      users[user].quota = QUOTA_W'(quota);
    end
  endtask

  function automatic int grants_of(input int first, input int last);
    int total;
    total = 0;
    for (int user = first; user <= last; user++) total += user_grants[user];
    return total;
  endfunction

  function automatic int passes_in_flight(input int index);
    int count;
    count = 0;
    for (int number = 0; number < model[index].num_cw; number++) begin
      cw_model_t entry;
      entry = cws[(model[index].cw_base + number) % NUM_CW];
      if (entry.in_flight && entry.pass != 0) count++;
    end
    return count;
  endfunction

  task automatic wait_until_grants(input int first, input int last, input int count,
                                   input int limit);
    int guard;
    guard = 0;
    while (grants_of(first, last) < count) begin
      @(posedge clk);
      if (++guard > limit) begin
        $fatal(1, "users %0d to %0d had %0d extra passes after %0d cycles", first, last,
               grants_of(first, last), limit);
      end
    end
  endtask

  // A choice of the round robin timed against an admission. The user's other
  // codeword waits for quota room, and the choice starts two cycles after the
  // pages of the pass in flight are given back. The offer is set from that
  // cycle, so that the job, taken in the cycle after its offer, is admitted a
  // number of cycles after the choice starts. The cycle in which the choice
  // reaches its commit step is recorded.
  bit room_race_armed;
  int room_race_delay;
  cycle_t room_race_choice;
  cycle_t room_race_commit;

  always @(posedge clk) begin
    if (rst_n && room_race_armed && offer_at == 0 &&
        u_dut.u_pass_control.user_held_r[room_race_user] != 0 &&
        u_dut.u_pass_control.user_held_next[room_race_user] == 0) begin
      offer_at = cycle + cycle_t'(room_race_delay) + 2'd2;
    end
    if (rst_n && room_race_armed && u_dut.u_pass_control.u_pass_select.drr_start) begin
      if (offer_at == 0) $fatal(1, "choice started before the user's pages were given back");
      room_race_armed = 0;
      room_race_choice = cycle;
      room_race_commit = 0;
    end
    if (rst_n && room_race_choice != 0 && room_race_commit == 0 &&
        int'(u_dut.u_pass_control.u_pass_select.state_r) == 4) begin
      room_race_commit = cycle;
    end
  end

  // codeword state in every cycle of a window, for the abort against the publish report
  cycle_t soft_watch_first;
  cycle_t soft_watch_last;
  cw_t soft_watch_cw;
  cw_soft_t soft_watch[int];
  cycle_t watched_publish;

  always @(posedge clk) begin
    if (rst_n && soft_watch_first != 0 && cycle >= soft_watch_first && cycle <= soft_watch_last) begin
      soft_watch[int'(cycle - soft_watch_first)] = cw_soft[soft_watch_cw];
    end
    if (rst_n && publish_valid && publish.cw == soft_watch_cw && soft_watch_first != 0) begin
      watched_publish = cycle;
    end
  end

  task automatic abort_at(input int index, input cycle_t when);
    while (abort_valid || cycle + 1'b1 < when) @(posedge clk);
    abort_valid <= 1'b1;
    abort_tag   <= 16'(model[index].tag);
    abort_index = index;
    model[index].abort_sent = 1;
    @(posedge clk);
    abort_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
  endtask

  function automatic int held_publish(input int index);
    foreach (publish_events[entry]) begin
      if (publish_events[entry].job == index && publish_events[entry].due == '1) return entry;
    end
    return -1;
  endfunction

  int frame_a;
  int frame_b;
  int jobs_of[$];
  int counts[NUM_USERS];
  int index;
  int seed;
  string only_section;

  task automatic report_totals();
    $display("scheduler: %0d completions, %0d decodes, %0d order checks, %0d frames released",
             completions, decode_count, edf_checks, released_frames);
    $display("scheduler: %0d round robin decisions, %0d grants checked, %0d publish reports",
             drr_decisions, grants_checked, publishes);
    $display("scheduler: %0d grants checked for quota room", room_checks);
    $display("scheduler: %0d grants checked against a catch-up charge", catchup_grants);
    $display("scheduler: %0d round robin choices dropped at their commit step", drr_dropped);
    if (rule_errors != 0) $fatal(1, "%0d admission or publish rules broken", rule_errors);
    $display("TEST PASSED");
  endtask

  task automatic immediate_section();
    section("a late job offered in the first cycle after reset");
    frame_a = new_frame(8'd1, FFT_2048, 2);
    index = new_job(frame_a, 4'd0, 3);
    model[index].immediate = 1;
    model[index].late = 1;
    job_valid = 1'b1;
    job = job_word(index);
    offer_queue.push_back(index);

    // The offer starts in the last cycle of the unit's reset. It is judged in
    // the first cycle out of reset, so the ready must follow in the next one.
    @(posedge clk);
    if (unit_rst_n) $fatal(1, "late job not offered in reset");
    @(posedge clk);
    if (!unit_rst_n || job_ready) $fatal(1, "late job taken before it was judged");
    @(posedge clk);
    if (!job_ready) $fatal(1, "late job offered as the scheduler left reset not taken");
    wait_completions(200);

    // invalid jobs complete at once with their reason
    section("invalid jobs complete at once with their reason");
    for (int reason = 1; reason <= 13; reason++) begin
      index = new_job(frame_a, 4'(reason), 2);
      model[index].immediate = 1;
      model[index].reason = invalid_reason_e'(reason);
      offer_queue.push_back(index);
    end
    wait_completions(2000);
  endtask

  task automatic one_frame_section();
    section("one frame, three users");
    frame_a = new_frame(8'd2, FFT_2048, 2);
    for (int user = 0; user < 3; user++) void'(new_job(frame_a, 4'(user), 2 + 3 * user));
    for (int index = job_count - 3; index < job_count; index++) offer_queue.push_back(index);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_completions(20000);
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
  endtask

  task automatic edf_section();
    section("earliest deadline first: a short frame started after a long one goes first");
    frame_a = new_frame(8'd3, FFT_2048, 13);
    for (int user = 0; user < 4; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 6));
    wait_admitted(frame_a);
    start_frame(frame_a);
    report_channel(frame_a, 1'b0);
    frame_b = new_frame(8'd4, FFT_512, 1);
    for (int user = 0; user < 4; user++) offer_queue.push_back(new_job(frame_b, 4'(user), 6));
    wait_admitted(frame_b);
    decode_ready_percent = 0;
    start_frame(frame_b);
    report_channel(frame_b, 1'b0);
    report_codewords(frame_a);
    report_codewords(frame_b);
    wait_cycles(800);
    decode_ready_percent = 30;
    end_frame(frame_a, 4);
    end_frame(frame_b, 0);
    wait_completions(40000);
    sweep_frame(frame_a);
    sweep_frame(frame_b);
    wait_cycles(20);
    check_released();
  endtask

  task automatic frames_section();
    section("jobs bound to a replaced configuration, a lost frame and a cut frame");
    frame_a = new_frame(8'd5, FFT_1024, 3);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 3));
    wait_admitted(frame_a);
    frame_b = new_frame(8'd6, FFT_1024, 3);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_b, 4'(user), 3));
    wait_admitted(frame_b);
    start_frame(frame_b);
    report_channel(frame_b, 1'b1);
    end_frame(frame_b, 0);
    wait_completions(5000);
    frame_a = new_frame(8'd7, FFT_1024, 4);
    for (int user = 0; user < 3; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 4));
    wait_admitted(frame_a);
    start_frame(frame_a);
    report_channel(frame_a, 1'b0);
    wait_cycles(150);
    cut_frame(frame_a, 2);
    report_codewords(frame_a);
    wait_completions(20000);
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();

    section("a frame cut after its pilot, with no data symbol received");
    frame_a = new_frame(8'd11, FFT_512, 3);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 2));
    wait_admitted(frame_a);
    start_frame(frame_a);
    wait_cycles(40);
    cut_frame(frame_a, 1);
    sweep_frame(frame_a);
    send_event(EVENT_PILOT_DONE, frame_a, 0, 0);
    report_channel(frame_a, 1'b0);
    wait_completions(5000);
    wait_cycles(20);
    check_released();
    check_records_left(frame_a);

    section("a frame cut inside data symbol 2, with data symbol 1 received");
    frame_a = new_frame(8'd12, FFT_512, 3);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 2));
    wait_admitted(frame_a);
    start_frame(frame_a);
    wait_cycles(40);
    cut_frame(frame_a, 2);
    send_event(EVENT_PILOT_DONE, frame_a, 0, 0);
    report_channel(frame_a, 1'b0);
    send_symbol(frame_a, 1, 0);
    wait_completions(5000);
    wait_cycles(200);
    if (frames[frame_a].released) $fatal(1, "frame %0d released before its sweep", frame_a);
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
    check_records_left(frame_a);

    section("a frame cut before its pilot was queued, then a complete frame");
    frame_a = new_frame(8'd13, FFT_512, 2);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 2));
    wait_admitted(frame_a);
    start_frame(frame_a);
    wait_cycles(40);
    cut_frame(frame_a, 0);
    wait_completions(5000);
    check_records_left(frame_a);
    frame_b = new_frame(8'd14, FFT_512, 2);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_b, 4'(user), 2));
    wait_admitted(frame_b);
    run_frame(frame_b, 0);
    wait_completions(20000);
    sweep_frame(frame_b);
    wait_cycles(20);
    check_released();
    check_records_left(frame_b);
  endtask

  task automatic watchdog_section();
    section("watchdog on a job whose codewords never arrive");
    watchdog_limit = 32'd3000;
    frame_a = new_frame(8'd8, FFT_512, 1);
    index = new_job(frame_a, 4'd0, 2);
    model[index].withhold = 1;
    offer_queue.push_back(index);
    offer_queue.push_back(new_job(frame_a, 4'd1, 2));
    wait_admitted(frame_a);
    run_frame(frame_a, 5);
    wait_completions(10000);
    sweep_frame(frame_a);
    watchdog_limit = 32'd1_000_000;
    wait_cycles(20);
    check_released();
  endtask

  task automatic indices_section();
    section("codeword indices run short, so admission waits for a release");
    frame_a = new_frame(8'd9, FFT_2048, 2);
    for (int user = 0; user < 3; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 150));
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    frame_b = new_frame(8'd10, FFT_2048, 2);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_b, 4'(user), 150));
    wait_cycles(500);
    if (model[job_count-1].admitted) $fatal(1, "admitted beyond the free codeword indices");
    // The first frame's record holds its indices until it is swept, so the
    // second frame waits after every job of the first has completed.
    begin
      int guard;
      guard = 0;
      while (!frame_completed(frame_a)) begin
        @(posedge clk);
        if (++guard > 20000) $fatal(1, "jobs of frame %0d not completed", frame_a);
      end
      wait_cycles(20);
      for (int index = job_count - 2; index < job_count; index++) begin
        if (model[index].admitted) $fatal(1, "job %0d admitted before the indices were released", index);
      end
    end
    sweep_frame(frame_a);
    wait_admitted(frame_b);
    run_frame(frame_b, 0);
    wait_completions(60000);
    sweep_frame(frame_b);
    wait_cycles(20);
    check_released();
  endtask

  task automatic random_section();
    section("random frames with errors, aborts and backpressure");
    error_percent = 6;
    for (int round = 0; round < 24; round++) begin
      int users_in_frame;
      decode_ready_percent = draw(20, 90);
      compl_ready_percent = draw(20, 90);
      frame_a = new_frame(8'(20 + round), fft_size_e'(draw(0, 2)), draw(1, 13));
      users_in_frame = draw(1, 8);
      for (int user = 0; user < users_in_frame; user++) begin
        offer_queue.push_back(new_job(frame_a, 4'(user), draw(1, 24)));
      end
      wait_admitted(frame_a);
      run_frame(frame_a, chance(10) ? draw(1, 50) : 0);
      for (int step = 0; step < 3; step++) begin
        wait_cycles(draw(50, 400));
        if (chance(40)) begin
          index = job_count - 1 - draw(0, users_in_frame - 1);
          abort(index);
        end
      end
      if (round % 3 == 2) begin
        wait_completions(60000);
        for (int frame = 0; frame < frame_count; frame++) begin
          if (frames[frame].started && !frames[frame].swept && !frames[frame].lost)
            sweep_frame(frame);
        end
        wait_cycles(20);
        check_released();
      end
    end
  endtask

  task automatic abort_race_section();
    section("aborts racing the normal end of a job");
    error_percent = 0;
    for (int round = 0; round < 10; round++) begin
      frame_a = new_frame(8'(60 + round), FFT_512, 1);
      index   = new_job(frame_a, 4'd0, 1);
      offer_queue.push_back(index);
      wait_admitted(frame_a);
      run_frame(frame_a, 0);
      while (model[index].results == 0) @(posedge clk);
      while (model[index].writes_pending != 0) @(posedge clk);
      wait_cycles(draw(0, 4));
      abort(index);
      wait_completions(20000);
      sweep_frame(frame_a);
    end
    wait_cycles(20);
    check_released();
  endtask

  task automatic shares_section();
    section("extra passes shared by saturated users of weights 15, 10, 5 and 1");
    error_percent = 0;
    decode_ready_percent = 80;
    compl_ready_percent = 80;
    open_users(1023);
    for (int user = 0; user < NUM_USERS; user++) user_grants[user] = 0;
    frame_a = new_frame(8'd90, FFT_512, 2);
    jobs_of.delete();
    jobs_of.push_back(extra_job(frame_a, 4'd0, 24, 15, 15));
    jobs_of.push_back(extra_job(frame_a, 4'd1, 24, 10, 15));
    jobs_of.push_back(extra_job(frame_a, 4'd2, 24, 5, 15));
    jobs_of.push_back(extra_job(frame_a, 4'd3, 24, 1, 15));
    foreach (jobs_of[entry]) offer_queue.push_back(jobs_of[entry]);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_until_grants(0, 3, 400, 200000);
    for (int user = 0; user < 4; user++) counts[user] = user_grants[user];
    begin
      automatic int weights[4] = '{15, 10, 5, 1};
      int total;
      total = counts[0] + counts[1] + counts[2] + counts[3];
      for (int user = 0; user < 4; user++) begin
        real share;
        real target;
        share = real'(counts[user]) / real'(total);
        target = real'(weights[user]) / 31.0;
        $display("user %0d weight %0d: %0d of %0d extra passes, share %0.4f, weight share %0.4f",
                 user, weights[user], counts[user], total, share, target);
        if (counts[user] < 10 || share < 0.9 * target || share > 1.1 * target) begin
          $fatal(1, "user %0d share %0.4f outside 10%% of %0.4f", user, share, target);
        end
      end
    end
    // the users leave the round as their codewords pass
    section("the users leave the round as their codewords pass");
    foreach (jobs_of[entry]) model[jobs_of[entry]].crc_percent = 100;
    wait_completions(200000);
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
  endtask

  task automatic weight_section();
    section("weight 0 gets no extra pass, a maximum of two passes gives one each");
    frame_a = new_frame(8'd91, FFT_1024, 3);
    jobs_of.delete();
    for (int user = 0; user < NUM_USERS; user++) user_grants[user] = 0;
    jobs_of.push_back(extra_job(frame_a, 4'd4, 6, 0, 4));
    jobs_of.push_back(extra_job(frame_a, 4'd5, 5, 8, 2));
    jobs_of.push_back(extra_job(frame_a, 4'd6, 4, 3, 3));
    foreach (jobs_of[entry]) offer_queue.push_back(jobs_of[entry]);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_completions(100000);
    if (model[jobs_of[0]].extra_passes != 0 || model[jobs_of[1]].extra_passes != 5 ||
        model[jobs_of[2]].extra_passes != 8 || user_grants[4] != 0) begin
      $fatal(1, "extra passes %0d, %0d, %0d against 0, 5 and 8", model[jobs_of[0]].extra_passes,
             model[jobs_of[1]].extra_passes, model[jobs_of[2]].extra_passes);
    end
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
  endtask

  task automatic retry_section();
    section("quota retry as a per-codeword pass, and a quota too small for any retry");
    frame_a = new_frame(8'd92, FFT_512, 2);
    jobs_of.delete();
    jobs_of.push_back(extra_job(frame_a, 4'd7, 12, 6, 3));
    jobs_of.push_back(extra_job(frame_a, 4'd8, 6, 6, 3));
    model[jobs_of[0]].drop_percent = 40;
    model[jobs_of[1]].drop_percent = 100;
    users[8].quota = '0;
    foreach (jobs_of[entry]) offer_queue.push_back(jobs_of[entry]);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_completions(100000);
    // a retried codeword is decoded and its drop still counts in DROP_COUNT
    if (!all_decoded(jobs_of[0])) begin
      $fatal(1, "dropped codewords of job %0d not retried", jobs_of[0]);
    end
    if (job_drops(jobs_of[1]) == 0) $fatal(1, "no codeword of job %0d dropped", jobs_of[1]);
    users[8].quota = 10'd1023;
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
  endtask

  task automatic release_section();
    section("a new frame's data symbols force the release with an extra pass in flight");
    frame_a = new_frame(8'd93, FFT_512, 2);
    index = extra_job(frame_a, 4'd9, 4, 15, 15);
    offer_queue.push_back(index);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    while (passes_in_flight(index) == 0 || model[index].grants < 6) @(posedge clk);
    frame_b = new_frame(8'd94, FFT_512, 13);
    start_frame(frame_b);
    report_channel(frame_b, 1'b0);
    end_frame(frame_b, 0);
    wait_cycles(2);
    if (!jobs[model[index].slot].release_due) $fatal(1, "release of frame %0d not due", frame_a);
    if (passes_in_flight(index) == 0) $fatal(1, "no extra pass in flight at the release");
    wait_completions(100000);
    sweep_frame(frame_a);
    sweep_frame(frame_b);
    wait_cycles(20);
    check_released();

    // A frame whose first passes cannot be decoded keeps its weights until its
    // release is due, and gives them up then, long before its completions.
    section("weights given up once the release is due, with every first-pass decode held");
    begin
      int decode_percent;
      decode_percent = decode_ready_percent;
      decode_ready_percent = 0;
      frame_a = new_frame(8'd95, FFT_512, 2);
      index = new_job(frame_a, 4'd9, 3);
      offer_queue.push_back(index);
      wait_admitted(frame_a);
      run_frame(frame_a, 0);
      sweep_frame(frame_a);
      wait_cycles(50);
      if (frames[frame_a].released) $fatal(1, "weights given up with decodes to come and no release due");
      frame_b = new_frame(8'd96, FFT_512, 13);
      start_frame(frame_b);
      report_channel(frame_b, 1'b0);
      end_frame(frame_b, 0);
      wait_cycles(10);
      if (!jobs[model[index].slot].release_due) $fatal(1, "release of frame %0d not due", frame_a);
      if (!frames[frame_a].released) $fatal(1, "weights kept with the release due and no pass in detection");
      if (model[index].completed) $fatal(1, "job completed before its decodes");
      decode_ready_percent = decode_percent;
      wait_completions(100000);
      sweep_frame(frame_b);
      wait_cycles(20);
      check_released();
    end
  endtask

  task automatic abort_pass_section();
    section("abort with an extra pass in detection, and a watchdog in mid-pass");
    frame_a = new_frame(8'd95, FFT_512, 2);
    index = extra_job(frame_a, 4'd10, 6, 15, 15);
    offer_queue.push_back(index);
    frame_b = index;
    index = extra_job(frame_a, 4'd11, 6, 15, 15);
    offer_queue.push_back(index);
    wait_admitted(frame_a);
    watchdog_limit = 32'(cycle - model[index].admit_cycle) + 32'd6000;
    run_frame(frame_a, 0);
    begin
      bit detecting;
      detecting = 0;
      while (!detecting) begin
        @(posedge clk);
        foreach (detect_list[entry]) begin
          if (detect_list[entry].job == frame_b && !detect_list[entry].done_sent) detecting = 1;
        end
      end
    end
    abort(frame_b);
    wait_completions(100000);
    if (!model[frame_b].abort_hit) $fatal(1, "abort of job %0d missed", frame_b);
    if (model[index].extra_passes == 0) $fatal(1, "job %0d had no extra pass", index);
    watchdog_limit = 32'd1_000_000;
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
  endtask

  task automatic held_section();
    section("slot reuse before a granted pass starts: the held grant keeps its job open");
    frame_a = new_frame(8'd96, FFT_512, 2);
    index = extra_job(frame_a, 4'd12, 4, 15, 15);
    offer_queue.push_back(index);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    while (model[index].grants < 3) @(posedge clk);
    pass_ready_percent = 0;
    while (!(pass_valid && slot_job[pass.job] == index)) @(posedge clk);
    frame_b = new_frame(8'd97, FFT_512, 13);
    start_frame(frame_b);
    report_channel(frame_b, 1'b0);
    end_frame(frame_b, 0);
    wait_cycles(300);
    if (!jobs[model[index].slot].release_due) $fatal(1, "release of frame %0d not due", frame_a);
    if (model[index].presented) $fatal(1, "job %0d completed with its grant not started", index);
    if (!pass_valid) $fatal(1, "granted pass withdrawn");
    pass_ready_percent = 60;
    wait_completions(100000);
    sweep_frame(frame_a);
    sweep_frame(frame_b);
    wait_cycles(20);
    check_released();
  endtask

  task automatic quota_one_section();
    section("a quota of one codeword's pages with passes beyond the first and retries");
    frame_a = new_frame(8'd98, FFT_512, 2);
    index = extra_job(frame_a, 4'd13, 4, 15, 3);
    model[index].drop_percent = 100;
    users[13].quota = QUOTA_W'(job_pages(index));
    offer_queue.push_back(index);
    frame_b = extra_job(frame_a, 4'd14, 4, 15, 3);
    offer_queue.push_back(frame_b);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    // the sweep's reserve leaves no room until the frame is swept
    while (report_queue.size() != 0) @(posedge clk);
    sweep_frame(frame_a);
    wait_completions(100000);
    if (model[index].extra_passes == 0) $fatal(1, "job %0d had no extra pass", index);
    if (job_drops(index) == 0) $fatal(1, "no codeword of job %0d dropped", index);
    users[13].quota = 10'd1023;
    wait_cycles(20);
    check_released();
  endtask

  task automatic retry_abort_section();
    section("a host abort in every cycle around the choice of a quota retry");
    begin
      int refused;
      int granted;
      refused = 0;
      granted = 0;
      for (int offset = 0; offset <= 20; offset++) begin
        int guard;
        frame_a = new_frame(8'(110 + offset), FFT_512, 1);
        index = extra_job(frame_a, 4'd15, 1, 15, 3);
        model[index].drop_percent = 100;
        model[index].withhold = 1;
        offer_queue.push_back(index);
        wait_admitted(frame_a);
        race_job = index;
        race_report_cycle = 0;
        race_retry_cycle = 0;
        run_frame(frame_a, 0);
        report_queue.push_back(index);
        guard = 0;
        while (race_report_cycle == 0) begin
          @(posedge clk);
          if (++guard > 2000) $fatal(1, "codeword of job %0d never reported", index);
        end
        while (cycle < race_report_cycle + cycle_t'(offset)) @(posedge clk);
        abort(index);
        if (!model[index].abort_hit) $fatal(1, "abort of job %0d missed", index);
        $display("abort %0d cycles after the dropped report: retry %s", model[index].abort_cycle -
                 race_report_cycle, race_retry_cycle == 0 ? "refused" : "granted");
        if (race_retry_cycle == 0) refused++;
        else granted++;
        wait_completions(100000);
        sweep_frame(frame_a);
        wait_cycles(20);
        check_released();
      end
      race_job = -1;
      if (refused == 0 || granted == 0) begin
        $fatal(1, "aborts missed the retry choice: %0d refused, %0d granted", refused, granted);
      end
    end
  endtask

  task automatic reset_section();
    section("reset in mid-traffic, then a frame from the first cycle after it");
    frame_a = new_frame(8'd80, FFT_2048, 3);
    for (int user = 0; user < 4; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 10));
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_cycles(300);
    reset_all(3);
    frame_a = new_frame(8'd81, FFT_1024, 2);
    for (int user = 0; user < 3; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 5));
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_completions(20000);
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();
  endtask

  task automatic room_race_section();
    // quota room around an admission: a choice of the round robin reaches its
    // commit step from two cycles before to five after the admission of a job
    // whose codewords leave its user no room
    section("quota room around an admission, a grant offered in every cycle around it");
    begin
      int offsets_seen[int];
      for (int delay = 0; delay <= 10; delay++) begin
        int first;
        int second;
        int guard;
        int offset;
        frame_a = new_frame(8'(140 + 3 * delay), FFT_512, 1);
        first = extra_job(frame_a, 4'd5, 2, 15, 15);
        users[5].quota = 10'd1;
        offer_queue.push_back(first);
        wait_admitted(frame_a);
        run_frame(frame_a, 0);
        sweep_frame(frame_a);
        guard = 0;
        while (model[first].grants < 1) begin
          @(posedge clk);
          if (++guard > 20000) $fatal(1, "job %0d had no extra pass", first);
        end
        // a job of the same user with two pages per codeword against a QUOTA of one
        frame_b = new_frame(8'(141 + 3 * delay), FFT_512, 1);
        second = extra_job(frame_b, 4'd5, 1, 15, 15);
        model[second].e_len = 2 * 300;
        offer_hold = 1;
        offer_queue.push_back(second);
        room_race_grants = 0;
        room_race_user = 5;
        room_race_delay = delay;
        room_race_choice = 0;
        room_race_armed = 1;
        guard = 0;
        while (!model[second].admitted) begin
          @(posedge clk);
          if (++guard > 20000) $fatal(1, "job %0d never admitted", second);
        end
        if (room_race_admit != model[second].admit_cycle) $fatal(1, "admission not seen in time");
        offer_at = 0;
        wait_cycles(60);
        offset = int'(room_race_commit) - int'(room_race_admit);
        $display("choice started %0d cycles before the admission reached its commit step %0d cycles after it: %0d grants to the user",
                 int'(room_race_admit) - int'(room_race_choice), offset, room_race_grants);
        offsets_seen[offset] = 1;
        room_race_admit = 0;
        room_race_user = -1;
        offer_hold = 0;
        abort(first);
        guard = 0;
        while (!model[first].completed) begin
          @(posedge clk);
          if (++guard > 40000) $fatal(1, "aborted job %0d not completed", first);
        end
        // the second job's frame never starts, and the next frame start orphans it
        frame_a = new_frame(8'(142 + 3 * delay), FFT_512, 1);
        start_frame(frame_a);
        report_channel(frame_a, 1'b0);
        end_frame(frame_a, 0);
        wait_completions(40000);
        sweep_frame(frame_a);
        wait_cycles(20);
        check_released();
      end
      users[5].quota = 10'd1023;
      for (int offset = -2; offset <= 5; offset++) begin
        if (!offsets_seen.exists(offset)) begin
          $fatal(1, "no choice reached its commit step %0d cycles after the admission", offset);
        end
      end
    end
  endtask

  task automatic abort_publish_section();
    // an abort from two cycles before to two cycles after the publish report
    section("an abort from two cycles before to two cycles after the publish report");
    for (int offset = -2; offset <= 2; offset++) begin
      int guard;
      int entry;
      int measured;
      cycle_t stop;
      logic version_before;
      frame_a = new_frame(8'(202 + offset), FFT_512, 1);
      index = extra_job(frame_a, 4'd6, 1, 15, 15);
      hold_publish_job = index;
      offer_queue.push_back(index);
      wait_admitted(frame_a);
      run_frame(frame_a, 0);
      sweep_frame(frame_a);
      guard = 0;
      entry = -1;
      while (entry < 0) begin
        @(posedge clk);
        entry = held_publish(index);
        if (++guard > 20000) $fatal(1, "no publish report of job %0d", index);
      end
      soft_watch_cw = publish_events[entry].cw;
      version_before = cw_soft[soft_watch_cw].version;
      if (cw_soft[soft_watch_cw].state !== SOFT_NONE) begin
        $fatal(1, "codeword %0d published before its report", soft_watch_cw);
      end
      stop = cycle + 30;
      soft_watch.delete();
      watched_publish = 0;
      soft_watch_first = stop - 4;
      soft_watch_last = stop + 12;
      publish_events[entry].due = stop + cycle_t'(offset) - 1'b1;
      abort_at(index, stop);
      wait_cycles(20);
      if (!model[index].abort_hit || model[index].abort_cycle != stop) begin
        $fatal(1, "abort of job %0d taken in cycle %0d, planned %0d", index, model[index].abort_cycle,
               stop);
      end
      measured = int'(watched_publish) - int'(stop);
      if (measured != offset) $fatal(1, "publish report %0d cycles after the abort, planned %0d",
                                     measured, offset);
      // the interface's table of abort and publish report
      for (int when = -3; when <= 12; when++) begin
        cw_soft_t seen;
        seen = soft_watch[when + 4];
        if (when >= 1 && seen.state !== SOFT_ABORTED) begin
          rule_failed($sformatf("report at %0d: codeword not aborted %0d cycles after the abort", offset, when));
        end
        if (offset < 0 && when > offset && when <= 0 && seen !== {SOFT_PUBLISHED, !version_before}) begin
          rule_failed($sformatf("report at %0d: codeword not published %0d cycles after the abort", offset, when));
        end
        if (offset >= 0 && when > offset && seen.version !== version_before) begin
          rule_failed($sformatf("report at %0d: version flipped %0d cycles after the abort", offset, when));
        end
        if (when <= offset && when <= 0 && seen.state !== SOFT_NONE) begin
          rule_failed($sformatf("report at %0d: codeword state %0d before the report", offset, seen.state));
        end
      end
      $display("publish report %0d cycles after the abort: version %s, %s from the cycle after the abort",
               offset, soft_watch[16].version === version_before ? "kept" : "flipped",
               soft_watch[5].state === SOFT_ABORTED ? "aborted" : "not aborted");
      soft_watch_first = 0;
      hold_publish_job = -1;
      wait_completions(40000);
      wait_cycles(20);
      check_released();
    end
  endtask

  task automatic catchup_section();
    // the sweep's catch-up: a later frame's data symbols wait unswept while
    // an earlier frame's job takes extra passes
    section("the sweep's catch-up charge against passes of an earlier frame");
    begin
      int grants_before;
      int step_grants[12];
      frame_a = new_frame(8'd210, FFT_2048, 3);
      frames[frame_a].num_sc = 400;
      index = extra_job(frame_a, 4'd7, 8, 15, 15);
      offer_queue.push_back(index);
      wait_admitted(frame_a);
      start_frame(frame_a);
      report_channel(frame_a, 1'b0);
      report_codewords(frame_a);
      end_frame(frame_a, 0);
      sweep_frame(frame_a);
      while (model[index].grants < 3) @(posedge clk);
      frame_b = new_frame(8'd211, FFT_2048, 6);
      frames[frame_b].num_sc = 1600;
      start_frame(frame_b);
      report_channel(frame_b, 1'b0);
      send_event(EVENT_PILOT_DONE, frame_b, 0, 0);
      // five symbols received and none swept, then swept one at a time
      for (int step = 0; step < 11; step++) begin
        if (step < 5) send_symbol(frame_b, step + 1, 0);
        else if (step < 10) sweep_symbol(frame_b);
        else send_symbol(frame_b, 6, 0);
        // a pass offered now was granted before the step took effect, so it
        // is taken before the step's passes are counted
        @(posedge clk);
        while (pass_valid) @(posedge clk);
        grants_before = model[index].grants;
        wait_cycles(500);
        step_grants[step] = model[index].grants - grants_before;
        $display("catch-up step %0d: charge %0d slots, %0d slots left, %0d extra passes (%0d received, %0d swept, K %0d, started %0d released %0d)", step,
                 catchup_at(cycle), (frames[frame_a].first_slot - ring_slot + NUM_SLOTS) % NUM_SLOTS,
                 step_grants[step], symbol_cycles[frame_b].size(), sweep_cycles[frame_b].size(),
                 frames[frame_b].num_sc, frames[frame_b].started, frames[frame_b].released);
      end
      // passes go on below the charge, stop above it and come back as the backlog shrinks
      if (step_grants[1] == 0 || step_grants[2] == 0) $fatal(1, "no extra pass with a charge that fits");
      if (step_grants[3] != 0 || step_grants[4] != 0 || step_grants[5] != 0 || step_grants[6] != 0) begin
        rule_failed("extra passes granted while the catch-up charge did not fit");
      end
      if (step_grants[7] == 0 && step_grants[8] == 0) $fatal(1, "extra passes did not come back");
      model[index].crc_percent = 100;
      sweep_frame(frame_b);
      wait_completions(100000);
      wait_cycles(20);
      check_released();
    end
  endtask

  task automatic drop_section();
    // A choice of user 12 is dropped at its commit step by the catch-up charge
    // of a later frame's data symbol, which only user 12's longer codewords do
    // not fit. Users 9 to 11 fit at the same distance, so the decisions go on.
    section("a round robin choice dropped at its commit step leaves the deficits as they were");
    begin
      int users_of[4] = '{9, 10, 11, 12};
      int weights_of[4] = '{15, 10, 5, 8};
      int dropped_before;
      int grants_before[NUM_USERS];
      int guard;
      frame_a = new_frame(8'd220, FFT_512, 2);
      jobs_of.delete();
      for (int entry = 0; entry < 4; entry++) begin
        jobs_of.push_back(extra_job(frame_a, 4'(users_of[entry]), 4, weights_of[entry], 15));
      end
      // C = 400 needs four slots, C = 100 three
      model[jobs_of[3]].e_len = 2 * 400;
      foreach (jobs_of[entry]) offer_queue.push_back(jobs_of[entry]);
      wait_admitted(frame_a);
      run_frame(frame_a, 0);
      sweep_frame(frame_a);
      guard = 0;
      while (model[jobs_of[3]].grants < 2) begin
        @(posedge clk);
        if (++guard > 20000) $fatal(1, "user 12 had no extra pass");
      end

      // a later frame of 512 subcarriers per symbol, six symbols waiting, X = 3
      frame_b = new_frame(8'd221, FFT_2048, 13);
      frames[frame_b].num_sc = 512;
      start_frame(frame_b);
      report_channel(frame_b, 1'b0);
      send_event(EVENT_PILOT_DONE, frame_b, 0, 0);
      for (int symbol = 1; symbol <= 6; symbol++) send_symbol(frame_b, symbol, 0);

      // The seventh symbol leaves seven slots and X = 4, too few for user 12
      // (4 + X) and enough for the others (3 + X). It is sent as soon as a
      // choice of user 12 starts, so that the choice reaches its commit step
      // after it.
      dropped_before = dropped_user[12];
      guard = 0;
      while (!(drr_pending && drr_reference == 12)) begin
        @(posedge clk);
        if (++guard > 20000) $fatal(1, "no choice of user 12");
      end
      send_symbol(frame_b, 7, 0);
      for (int user = 0; user < NUM_USERS; user++) grants_before[user] = user_grants[user];
      guard = 0;
      while (grants_of(9, 11) < grants_before[9] + grants_before[10] + grants_before[11] + 8) begin
        @(posedge clk);
        if (++guard > 20000) $fatal(1, "users 9 to 11 stopped after the seventh symbol");
      end
      if (dropped_user[12] == dropped_before) $fatal(1, "the choice of user 12 was granted, not dropped");
      if (user_grants[12] != grants_before[12]) $fatal(1, "user 12 granted while the charge did not fit");

      // one sweep report brings X to 3, and user 12 back
      sweep_symbol(frame_b);
      guard = 0;
      while (user_grants[12] < grants_before[12] + 3) begin
        @(posedge clk);
        if (++guard > 20000) $fatal(1, "user 12 did not come back");
      end
      $display("choices dropped at the commit step: %0d of user 12; grants after it: %0d, %0d, %0d and %0d to users 9 to 12",
               dropped_user[12] - dropped_before, user_grants[9] - grants_before[9],
               user_grants[10] - grants_before[10], user_grants[11] - grants_before[11],
               user_grants[12] - grants_before[12]);

      foreach (jobs_of[entry]) model[jobs_of[entry]].crc_percent = 100;
      for (int symbol = 8; symbol <= 13; symbol++) send_symbol(frame_b, symbol, 0);
      send_event(EVENT_FRAME_END, frame_b, 13, 0);
      wait_completions(100000);
      sweep_frame(frame_b);
      wait_cycles(20);
      check_released();
    end
  endtask


  // Every frame record in use. The testbench plays the ingress, which refuses
  // a frame start while o_start_room is low, so the scheduler must see room
  // fall two cycles after the sixteenth record is taken and come back two
  // cycles after the first release, admission of a new frame must wait with
  // fifteen or sixteen records in use, and a refused frame must leave every
  // record and job as it was.
  cycle_t full_retire_cycle;
  int full_room_checks;

  always @(posedge clk) begin
    if (rst_n && full_retire_cycle == 0 && u_dut.u_frame_table.o_retire &&
        u_dut.u_frame_table.count_r == 5'd16 && section_turn == 20) begin
      full_retire_cycle = cycle;
    end
    if (rst_n && full_retire_cycle != 0 && cycle == full_retire_cycle + 1'b1) begin
      if (start_room !== 1'b0) $fatal(1, "room shown in the cycle after the first release");
      full_room_checks++;
    end
    if (rst_n && full_retire_cycle != 0 && cycle == full_retire_cycle + 2'd2) begin
      if (start_room !== 1'b1) $fatal(1, "no room two cycles after the first release");
      full_room_checks++;
    end
  end

  task automatic wait_finished(input int index);
    int guard;
    guard = 0;
    while (model[index].slot < 0 || !(u_dut.phase_r[model[index].slot] inside
           {bnc_control_pkg::PHASE_DONE, bnc_control_pkg::PHASE_STOPPED})) begin
      @(posedge clk);
      if (++guard > 20000) $fatal(1, "job %0d not finished", index);
    end
  endtask

  // a job of a new frame, shown to the scheduler without being offered
  task automatic probe_admission(input int frame, input bit expect_ready, input string what);
    int index;
    while (job_valid || offer_queue.size() != 0) @(posedge clk);
    index = new_job(frame, 4'd15, 1);
    @(negedge clk);
    job = job_word(index);
    @(negedge clk);
    if (job_ready !== expect_ready) begin
      $fatal(1, "%s: admission ready %b with %0d records in use", what, job_ready,
             u_dut.u_frame_table.count_r);
    end
    job = '0;
    job_count--;
  endtask

  task automatic full_section();
    int held[$];
    int frame;
    int refused;
    frame_event_t word;
    bnc_control_pkg::phase_e phases[NUM_JOBS];
    logic [15:0] valid_before;
    section("every frame record in use: admission waits, a refused frame changes nothing, records free up");
    full_retire_cycle = 0;
    full_room_checks = 0;
    compl_ready_percent = 0;

    // Completions are held, so every record stays except that of the job
    // whose completion waits in the output register.
    while (u_dut.u_frame_table.count_r < 5'd15) begin
      if (start_room !== 1'b1) $fatal(1, "no room with %0d records", u_dut.u_frame_table.count_r);
      frame = new_frame(8'(100 + frame_count % 100), FFT_512, 1);
      index = new_job(frame, 4'(frame_count % 15), 2);
      held.push_back(index);
      offer_queue.push_back(index);
      wait_admitted(frame);
      run_frame(frame, 0);
      sweep_frame(frame);
      wait_finished(index);
      if (frame_count > 200) $fatal(1, "records never filled");
    end
    probe_admission(new_frame(8'd230, FFT_512, 1), 1'b0, "fifteen records");

    // a frame without jobs takes the sixteenth record
    frame = new_frame(8'd231, FFT_512, 1);
    if (start_room !== 1'b1) $fatal(1, "no room with fifteen records");
    start_frame(frame);
    @(negedge clk);
    if (start_room !== 1'b1) $fatal(1, "room fell in the cycle the sixteenth record was taken");
    @(negedge clk);
    if (start_room !== 1'b0) $fatal(1, "room still shown with sixteen records");
    if (u_dut.u_frame_table.count_r != 5'd16) $fatal(1, "sixteenth record not taken");
    report_channel(frame, 1'b0);
    report_codewords(frame);
    end_frame(frame, 0);
    sweep_frame(frame);
    wait_cycles(20);
    probe_admission(new_frame(8'd232, FFT_512, 1), 1'b0, "sixteen records");

    // a refused frame, as the ingress reports it, touches no record or job
    refused = new_frame(8'd233, FFT_512, 1);
    for (int slot = 0; slot < NUM_JOBS; slot++) phases[slot] = u_dut.phase_r[slot];
    valid_before = u_dut.u_frame_table.valid_r;
    word = event_word(EVENT_FRAME_REFUSED, refused, 0, 0);
    @(negedge clk);
    frame_event <= word;
    @(posedge clk);
    frame_event <= '0;
    wait_cycles(10);
    if (u_dut.u_frame_table.count_r != 5'd16 || u_dut.u_frame_table.valid_r != valid_before ||
        u_dut.u_frame_table.o_orphan != '0 || start_room !== 1'b0) begin
      $fatal(1, "a refused frame changed the frame records");
    end
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      if (u_dut.phase_r[slot] != phases[slot]) $fatal(1, "a refused frame moved slot %0d", slot);
    end
    frames[refused].released = 1;

    // completions flow again, the records leave and room comes back
    compl_ready_percent = 100;
    wait_completions(40000);
    wait_cycles(20);
    if (full_room_checks != 2) $fatal(1, "room around the first release not checked");
    if (start_room !== 1'b1 || u_dut.u_frame_table.count_r > 5'd1) begin
      $fatal(1, "records not released after the completions: %0d in use",
             u_dut.u_frame_table.count_r);
    end
    $display("%0d: %0d frames held their records, room checked around the first release",
             cycle, held.size());

    // and a frame with jobs runs as usual
    compl_ready_percent = 80;
    frame = new_frame(8'd234, FFT_512, 1);
    for (int user = 0; user < 3; user++) offer_queue.push_back(new_job(frame, 4'(user), 3));
    wait_admitted(frame);
    run_frame(frame, 0);
    wait_completions(20000);
    sweep_frame(frame);
    wait_cycles(20);
    check_released();
  endtask

  // Each section runs in a process of its own, in turn, so that the C++ of
  // the sequence is split into functions that the compiler optimizes in
  // reasonable time.
  localparam int SECTIONS_DONE = -2;
  localparam string SECTION_NAMES[22] = '{
      "immediate",
      "one_frame",
      "edf",
      "frames",
      "watchdog",
      "indices",
      "random",
      "abort_race",
      "shares",
      "weight",
      "retry",
      "release",
      "abort_pass",
      "held",
      "quota_one",
      "retry_abort",
      "room",
      "abort",
      "catchup",
      "drop",
      "full",
      "reset"
  };

  int section_order[$];
  int section_step;
  int section_turn = -1;

  function automatic int section_index(input string name);
    foreach (SECTION_NAMES[number]) begin
      if (SECTION_NAMES[number] == name) return number;
    end
    return -1;
  endfunction

  function automatic void next_section();
    section_step++;
    section_turn = section_step < section_order.size() ? section_order[section_step] : SECTIONS_DONE;
  endfunction

  initial begin
    wait (section_turn == 0);
    immediate_section();
    next_section();
  end

  initial begin
    wait (section_turn == 1);
    one_frame_section();
    next_section();
  end

  initial begin
    wait (section_turn == 2);
    edf_section();
    next_section();
  end

  initial begin
    wait (section_turn == 3);
    frames_section();
    next_section();
  end

  initial begin
    wait (section_turn == 4);
    watchdog_section();
    next_section();
  end

  initial begin
    wait (section_turn == 5);
    indices_section();
    next_section();
  end

  initial begin
    wait (section_turn == 6);
    random_section();
    next_section();
  end

  initial begin
    wait (section_turn == 7);
    abort_race_section();
    next_section();
  end

  initial begin
    wait (section_turn == 8);
    shares_section();
    next_section();
  end

  initial begin
    wait (section_turn == 9);
    weight_section();
    next_section();
  end

  initial begin
    wait (section_turn == 10);
    retry_section();
    next_section();
  end

  initial begin
    wait (section_turn == 11);
    release_section();
    next_section();
  end

  initial begin
    wait (section_turn == 12);
    abort_pass_section();
    next_section();
  end

  initial begin
    wait (section_turn == 13);
    held_section();
    next_section();
  end

  initial begin
    wait (section_turn == 14);
    quota_one_section();
    next_section();
  end

  initial begin
    wait (section_turn == 15);
    retry_abort_section();
    next_section();
  end

  initial begin
    wait (section_turn == 16);
    room_race_section();
    next_section();
  end

  initial begin
    wait (section_turn == 17);
    abort_publish_section();
    next_section();
  end

  initial begin
    wait (section_turn == 18);
    catchup_section();
    next_section();
  end

  initial begin
    wait (section_turn == 19);
    drop_section();
    next_section();
  end

  initial begin
    wait (section_turn == 20);
    full_section();
    next_section();
  end

  initial begin
    wait (section_turn == 21);
    reset_section();
    next_section();
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 3;
    keep_going = $test$plusargs("keep_going");
    rule_errors = 0;
    random_state = 32'(seed) ^ 32'h2545_F491;
    job_count = 0;
    frame_count = 0;
    completions = 0;
    decode_count = 0;
    edf_checks = 0;
    released_frames = 0;
    decode_ready_percent = 70;
    compl_ready_percent = 70;
    error_percent = 0;
    watchdog_limit = 32'd1_000_000;
    users = '0;
    job = '0;
    abort_tag = '0;
    weight_progress = '0;
    publish = '0;
    pass_ready_percent = 60;
    extra_drop_percent = 0;
    drr_decisions = 0;
    drr_dropped = 0;
    for (int user = 0; user < NUM_USERS; user++) dropped_user[user] = 0;
    grants_checked = 0;
    publishes = 0;
    race_job = -1;
    race_report_cycle = 0;
    race_retry_cycle = 0;
    hold_publish_job = -1;
    room_race_user = -1;
    room_race_admit = 0;
    room_race_armed = 0;
    room_race_choice = 0;
    soft_watch_first = 0;
    catchup_grants = 0;
    offer_at = 0;
    offer_hold = 0;
    last_symbol_cycle = 0;
    for (int user = 0; user < NUM_USERS; user++) user_weight[user] = 0;
    sweep_done = '0;
    cw_ready = '0;
    dma_done = '0;
    result = '0;
    reset_all(4);

    // One section alone from reset, with the settings that the full run
    // leaves it, for a run of its own or against another copy of the design.
    if ($value$plusargs("section=%s", only_section)) begin
      case (only_section)
        "frames", "watchdog", "indices": decode_ready_percent = 30;
        "room", "abort", "catchup", "drop", "full": open_users(1023);
        "immediate", "one_frame", "edf", "random", "abort_race": ;
        default: begin
          open_users(1023);
          decode_ready_percent = 80;
          compl_ready_percent  = 80;
        end
      endcase
      section_order.push_back(section_index(only_section));
      if (section_order[0] < 0) $fatal(1, "unknown section %s", only_section);
    end else begin
      foreach (SECTION_NAMES[number]) section_order.push_back(number);
    end
    section_step = 0;
    section_turn = section_order[0];
    wait (section_turn == SECTIONS_DONE);

    report_totals();
    $finish;
  end

endmodule
