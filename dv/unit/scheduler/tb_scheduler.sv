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
  } job_model_t;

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
    cycle_t    due;
    int        job;
    dma_done_t done;
  } done_event_t;

  logic clk;
  logic rst_n;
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
      .i_pass_done_valid (1'b0),
      .i_pass_done       ('0),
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

  // host side, one offer at a time with random gaps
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
        end
        job_valid <= 1'b0;
      end else if (!job_valid && offer_queue.size() != 0 && chance(40)) begin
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

  task automatic send_event(input event_kind_e kind, input int frame, input int symbol,
                            input int overflow);
    frame_event <= '0;
    frame_event.valid <= 1'b1;
    frame_event.kind <= kind;
    frame_event.cfg.frame_id <= frames[frame].id;
    frame_event.cfg.fft_size <= frames[frame].fft_size;
    frame_event.cfg.cp_len <= 10'(frames[frame].cp_len);
    frame_event.cfg.num_symbols <= SYMBOL_W'(frames[frame].symbols);
    frame_event.symbol <= SYMBOL_W'(symbol);
    frame_event.overflow_count <= 16'(overflow);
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
    send_event(EVENT_SYMBOL_DONE, frame, frames[frame].symbols, overflow - overflow / 2);
    send_event(EVENT_FRAME_END, frame, frames[frame].symbols, 0);
    frames[frame].overflow = overflow;
  endtask

  task automatic cut_frame(input int frame, input int symbols);
    send_event(EVENT_FRAME_CUT, frame, symbols, 0);
    frames[frame].cut = 1;
    frames[frame].symbols = symbols;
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
    for (int symbol = 0; symbol < frames[frame].symbols; symbol++) begin
      sweep_done_valid <= 1'b1;
      sweep_done.frame_id <= frames[frame].id;
      sweep_done.symbol <= SYMBOL_W'(symbol);
      @(posedge clk);
      sweep_done_valid <= 1'b0;
      @(posedge clk);
    end
    frames[frame].swept = 1;
  endtask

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
    cw_ready_valid <= 1'b0;
    if (rst_n && env_on && report_queue.size() != 0 && chance(30)) begin
      int index;
      index = report_queue.pop_front();
      if (model[index].slot >= 0 && !model[index].notified &&
          model[index].reported < model[index].num_cw) begin
        bit dropped;
        bit partial;
        dropped = chance(error_percent);
        partial = !dropped && chance(error_percent);
        cw_ready_valid <= 1'b1;
        cw_ready.job <= job_t'(model[index].slot);
        cw_ready.cw <= cw_t'((model[index].cw_base + model[index].reported) % NUM_CW);
        cw_ready.dropped <= dropped;
        cw_ready.partial <= partial;
        if (dropped) model[index].drops++;
        if (dropped || partial) model[index].harq_bad = 1;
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
        index = slot_job[decode.job];
        position = -1;
        if (index < 0) $fatal(1, "decode for an unknown job slot %0d", decode.job);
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
        model[index].issued++;
        decode_count++;
        new_pass.cmd = decode;
        new_pass.job = index;
        new_pass.due = cycle + cycle_t'(draw(20, 150));
        new_pass.crc_ok = chance(80);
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
          if (!result[engine].dropped) begin
            model[done_pass.job].passes++;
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
          result[engine].harq_written <= head.harq_written;
          result[engine].dropped <= !engine_queue[engine][0].writes_started;
        end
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

  function automatic bit fields_match(input int index, input bit watchdog);
    bit same;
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
    same &= compl.data_valid === (!model[index].data_bad &&
                                  model[index].data_done >= model[index].num_cw);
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
          if (!fields_match(index, watchdog)) begin
            $display("overflow %0d/%0d frame %0d/%0d user %0d/%0d cw %0d/%0d",
                     compl.overflow_count, frames[model[index].frame].overflow, compl.frame_id,
                     frames[model[index].frame].id, compl.user, model[index].user, compl.num_cw,
                     model[index].num_cw);
            $fatal(
                1,
                "job %0d: status %0d/%0d crc %0d/%0d passes %0d/%0d drops %0d/%0d window %0d/%0d errors %0d,%0d/%0d,%0d harq %b data %b first %0d/%0d",
                index, compl.status, expected_status(index, watchdog), compl.crc_pass,
                model[index].crc, compl.passes, model[index].passes, compl.drop_count,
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

  // weight release in frame order after every job and the sweep
  always @(posedge clk) begin
    if (rst_n && weight_release) begin
      int frame;
      frame = -1;
      for (int index = 0; index < frame_count && frame < 0; index++) begin
        if (frames[index].started && !frames[index].lost && !frames[index].released) frame = index;
      end
      if (frame < 0) $fatal(1, "weight release with no frame to release");
      if (!frames[frame].swept) $fatal(1, "frame %0d released before its sweep", frame);
      for (int index = 0; index < job_count; index++) begin
        if (model[index].frame == frame && model[index].admitted && !model[index].presented) begin
          $fatal(1, "frame %0d released before job %0d completed", frame, index);
        end
      end
      frames[frame].released = 1;
      released_frames++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (job_ready || decode_valid || compl_valid || result_ready != '0 ||
        weight_release || abort_job_valid)) begin
      $fatal(1, "scheduler active in reset");
    end
    if (rst_n && (pass_valid || cw_soft != '0)) $fatal(1, "extra-pass outputs driven");
  end

  // helpers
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
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    offer_queue.delete();
    ready_list.delete();
    report_queue.delete();
    done_events.delete();
    for (int engine = 0; engine < NUM_ENGINES; engine++) engine_queue[engine].delete();
    for (int slot = 0; slot < NUM_JOBS; slot++) slot_job[slot] = -1;
    for (int index = 0; index < job_count; index++) model[index].completed = 1;
    for (int index = 0; index < frame_count; index++) frames[index].released = 1;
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

  int frame_a;
  int frame_b;
  int index;
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 3;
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
    publish_valid = 1'b0;
    publish = '0;
    pass_ready = 1'b1;
    sweep_done = '0;
    cw_ready = '0;
    dma_done = '0;
    result = '0;
    reset_all(4);

    // a late job offered in the first cycle after reset
    frame_a = new_frame(8'd1, FFT_2048, 2);
    index = new_job(frame_a, 4'd0, 3);
    model[index].immediate = 1;
    model[index].late = 1;
    job_valid = 1'b1;
    job = job_word(index);
    offer_queue.push_back(index);
    wait_completions(200);

    // invalid jobs complete at once with their reason
    for (int reason = 1; reason <= 13; reason++) begin
      index = new_job(frame_a, 4'(reason), 2);
      model[index].immediate = 1;
      model[index].reason = invalid_reason_e'(reason);
      offer_queue.push_back(index);
    end
    wait_completions(2000);

    // one frame, three users
    frame_a = new_frame(8'd2, FFT_2048, 2);
    for (int user = 0; user < 3; user++) void'(new_job(frame_a, 4'(user), 2 + 3 * user));
    for (int index = job_count - 3; index < job_count; index++) offer_queue.push_back(index);
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    wait_completions(20000);
    sweep_frame(frame_a);
    wait_cycles(20);
    check_released();

    // earliest deadline first: a short frame started after a long one goes first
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

    // jobs bound to a replaced configuration, a lost frame and a cut frame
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

    // watchdog on a job whose codewords never arrive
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

    // codeword indices run short, so admission waits for a release
    frame_a = new_frame(8'd9, FFT_2048, 2);
    for (int user = 0; user < 3; user++) offer_queue.push_back(new_job(frame_a, 4'(user), 150));
    wait_admitted(frame_a);
    run_frame(frame_a, 0);
    frame_b = new_frame(8'd10, FFT_2048, 2);
    for (int user = 0; user < 2; user++) offer_queue.push_back(new_job(frame_b, 4'(user), 150));
    wait_cycles(500);
    if (model[job_count-1].admitted) $fatal(1, "admitted beyond the free codeword indices");
    wait_cycles(20000);
    sweep_frame(frame_a);
    wait_admitted(frame_b);
    run_frame(frame_b, 0);
    wait_completions(60000);
    sweep_frame(frame_b);
    wait_cycles(20);
    check_released();

    // random frames with errors, aborts and backpressure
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

    // aborts racing the normal end of a job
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

    // reset in mid-traffic, then a frame from the first cycle after it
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

    $display("scheduler: %0d completions, %0d decodes, %0d order checks, %0d frames released",
             completions, decode_count, edf_checks, released_frames);
    $display("TEST PASSED");
    $finish;
  end

endmodule
