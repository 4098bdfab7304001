module tb_rate_recovery;

  import bnc_pkg::*;
  import bnc_decode_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int TARGET_LOADS_MAX = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  user_cfg_t [NUM_USERS-1:0] users = '0;
  job_alloc_t [NUM_JOBS-1:0] jobs = '0;
  code_write_t code_write = '0;
  logic llr_valid = 1'b0;
  logic llr_ready;
  llr_beat_t llr = '0;
  logic cw_ready_valid;
  cw_ready_t cw_ready;
  logic decode_valid = 1'b0;
  logic decode_ready;
  decode_cmd_t decode = '0;
  logic [NUM_ENGINES-1:0] load_valid;
  logic [NUM_ENGINES-1:0] load_ready = '0;
  load_beat_t [NUM_ENGINES-1:0] load;
  logic [NUM_ENGINES-1:0] writeback_valid = '0;
  logic [NUM_ENGINES-1:0] writeback_ready;
  writeback_beat_t [NUM_ENGINES-1:0] writeback = '0;
  logic harq_rd_req_valid;
  logic harq_rd_req_ready = 1'b0;
  dma_req_t harq_rd_req;
  logic harq_rd_data_valid = 1'b0;
  logic harq_rd_data_ready;
  dma_rdata_t harq_rd_data = '0;
  logic harq_wr_req_valid;
  logic harq_wr_req_ready = 1'b0;
  dma_req_t harq_wr_req;
  logic harq_wr_data_valid;
  logic harq_wr_data_ready = 1'b0;
  dma_wdata_t harq_wr_data;
  logic abort_valid = 1'b0;
  job_t abort_job = '0;

  always #1 clk = ~clk;

  // Rate recovery registers its reset once, so it is in reset from the cycle after rst_n falls
  // to the cycle after it rises. The port checks and the client models follow this copy.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  bnc_rate_recovery dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_users             (users),
      .i_jobs              (jobs),
      .i_code_write        (code_write),
      .i_llr_valid         (llr_valid),
      .o_llr_ready         (llr_ready),
      .i_llr               (llr),
      .o_cw_ready_valid    (cw_ready_valid),
      .o_cw_ready          (cw_ready),
      .i_decode_valid      (decode_valid),
      .o_decode_ready      (decode_ready),
      .i_decode            (decode),
      .o_load_valid        (load_valid),
      .i_load_ready        (load_ready),
      .o_load              (load),
      .i_engine_done_valid ('0),
      .i_engine_done       ('0),
      .i_writeback_valid   (writeback_valid),
      .o_writeback_ready   (writeback_ready),
      .i_writeback         (writeback),
      .o_harq_rd_req_valid (harq_rd_req_valid),
      .i_harq_rd_req_ready (harq_rd_req_ready),
      .o_harq_rd_req       (harq_rd_req),
      .i_harq_rd_data_valid(harq_rd_data_valid),
      .o_harq_rd_data_ready(harq_rd_data_ready),
      .i_harq_rd_data      (harq_rd_data),
      .o_harq_wr_req_valid (harq_wr_req_valid),
      .i_harq_wr_req_ready (harq_wr_req_ready),
      .o_harq_wr_req       (harq_wr_req),
      .o_harq_wr_data_valid(harq_wr_data_valid),
      .i_harq_wr_data_ready(harq_wr_data_ready),
      .o_harq_wr_data      (harq_wr_data),
      .i_abort_valid       (abort_valid),
      .i_abort_job         (abort_job)
  );

  string outdir;
  int script_fd;
  int reports_fd;
  int loads_fd;
  int reads_fd;
  int epoch = 0;
  longint cycle = 0;
  int gap_percent = 0;
  bit first_cycle_pending = 1'b0;

  // counters
  int reports_seen = 0;
  int loads_done = 0;
  int load_beats_seen = 0;
  int writes_done = 0;
  int reads_seen = 0;
  int mismatches = 0;
  int stall_cycles = 0;
  bit stall_window = 1'b0;
  int overlap_wait_cycles = 0;
  int dropped_seen = 0;
  int extra_seen = 0;
  int shared_beats = 0;
  int extra_dropped_seen = 0;
  int rewritten_seen = 0;
  int zero_loads = 0;
  int drop_loads = 0;
  int reports_total = 0;
  int loads_total = 0;
  bit load_all_zero = 1'b1;
  bit verbose = 1'b0;

  // decode commands waiting for their codeword's report
  typedef struct {
    int after;
    decode_cmd_t cmd;
    bit target;
  } pending_cmd_t;

  pending_cmd_t commands[$];

  // A race load is one whose job is aborted close to its command's take or its first beat.
  // Its expected drop and lanes follow from the cycles of the abort (a), the take (t) and the
  // first beat's transfer (f): the load is zero when a <= t, and drop is set on every beat when
  // the load is zero or f > a + 1.
  bit race_active = 1'b0;
  int race_job = -1;
  int race_hold = 0;
  int race_seen = 0;
  longint race_abort = -1;
  longint race_take = -1;
  longint race_first = -1;
  bit race_zero = 1'b0;
  bit race_drop = 1'b0;
  int race_cases[string];
  longint start_time[$];
  bit accept_target[$];
  longint target_cycles[$];

  // HARQ memory and responses
  logic [127:0] memory[longint];
  bit read_error[longint];
  dma_req_t read_queue[$];
  bit hold_writes = 1'b0;

  // write-back streams offered by the engines
  typedef struct {
    addr_t addr;
    int code;
    int user;
    int job;
    int beats;
    int seed;
  } stream_t;

  stream_t streams[NUM_ENGINES][$];
  stream_t expected_writes[$];

  function automatic logic [127:0] stream_data(int seed, int beat);
    logic [31:0] word;
    word = 32'(seed) * 32'd1000003 + 32'(beat) * 32'd7919 + 32'h5A5A;
    return {word, ~word, word ^ 32'hFFFF0000, word + 32'd1};
  endfunction

  function automatic int code_ncb(int code);
    int columns;
    int lift;
    columns = int'(dut.u_code_table.headers_r[code].columns);
    lift = int'(dut.u_code_table.headers_r[code].lift);
    return columns * lift;
  endfunction

  task automatic fail(string message);
    $display("MISMATCH at cycle %0d: %s", cycle, message);
    mismatches++;
    $fatal(1, "rate recovery testbench failed");
  endtask

  // clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
    if (stall_window && llr_valid && !llr_ready) begin
      stall_cycles <= stall_cycles + 1;
    end
    if (unit_rst_n && dut.u_loader.state_r == 3'd2 && dut.u_loader.overlap) begin
      overlap_wait_cycles <= overlap_wait_cycles + 1;
    end
  end

  // nothing is accepted or offered in reset
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      if (llr_ready || decode_ready || writeback_ready != '0 || harq_rd_data_ready ||
          cw_ready_valid || load_valid != '0 || harq_rd_req_valid || harq_wr_req_valid ||
          harq_wr_data_valid) begin
        fail("a port is active in reset");
      end
    end
  end

  // codeword reports
  always @(posedge clk) begin
    if (unit_rst_n && cw_ready_valid) begin
      int line_epoch;
      int cw;
      int job;
      int dropped;
      int partial;
      int extra;
      int rewritten;
      do begin
        if ($fscanf(
                reports_fd,
                "%d %d %d %d %d %d %d",
                line_epoch,
                cw,
                job,
                dropped,
                partial,
                extra,
                rewritten
            ) != 7) begin
          fail("unexpected codeword report");
        end
      end while (line_epoch < epoch);
      if (line_epoch != epoch || cw_ready.cw != cw_t'(cw) || cw_ready.job != job_t'(job) ||
          cw_ready.dropped != dropped[0] || cw_ready.partial != partial[0] ||
          cw_ready.extra != extra[0] || cw_ready.rewritten != rewritten[0]) begin
        fail($sformatf(
             "report cw %0d job %0d dropped %0d extra %0d rewritten %0d, expected cw %0d job %0d dropped %0d extra %0d rewritten %0d",
             cw_ready.cw,
             cw_ready.job,
             cw_ready.dropped,
             cw_ready.extra,
             cw_ready.rewritten,
             cw,
             job,
             dropped,
             extra,
             rewritten
             ));
      end
      rewritten_seen += int'(cw_ready.rewritten);
      if (cw_ready.dropped) begin
        dropped_seen++;
      end
      if (cw_ready.extra) begin
        extra_seen++;
        extra_dropped_seen += int'(cw_ready.dropped);
      end
      if (verbose) begin
        $display("%0d: report cw %0d job %0d dropped %0d", cycle, cw_ready.cw, cw_ready.job,
                 cw_ready.dropped);
      end
      reports_seen++;
    end
  end

  // decode command driver, each command once its codeword has been reported
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      decode_valid <= 1'b0;
    end else if (decode_valid) begin
      if (decode_ready) begin
        accept_target.push_back(commands[0].target);
        void'(commands.pop_front());
        decode_valid <= 1'b0;
      end
    end else if (commands.size() > 0 && reports_seen >= commands[0].after) begin
      decode_valid <= 1'b1;
      decode <= commands[0].cmd;
    end
  end

  // a load starts when the loader takes its command
  always @(posedge clk) begin
    if (unit_rst_n && dut.u_loader.command_pop) begin
      start_time.push_back(cycle);
      if (race_active && int'(dut.u_loader.command_head.job) == race_job) begin
        race_take = cycle;
      end
    end
    if (unit_rst_n && abort_valid && race_active && int'(abort_job) == race_job) begin
      race_abort = cycle;
    end
  end

  // load beats, both engines, with backpressure
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      load_ready <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (load_valid[engine] && load_ready[engine]) begin
          check_load(engine, load[engine]);
        end
      end
      load_ready <= 2'($urandom_range(0, 3));
      if ($urandom_range(0, 99) < 60) begin
        load_ready <= '1;
      end
      if (race_active) begin
        // the race load's first beat waits race_hold cycles once it is presented
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          if (load_valid[engine] && load[engine].first && int'(load[engine].cmd.job) == race_job &&
              !load_ready[engine]) begin
            race_seen++;
          end
        end
        load_ready <= race_seen >= race_hold ? '1 : '0;
      end
    end
  end

  // windows that the race phase must hit, as abort cycle minus take and first beat minus abort
  function automatic void note_race(longint after_take, longint first_after);
    $display("race: abort at take %0d, first beat at abort %0d, zero %0d, drop %0d", after_take,
             first_after, race_zero, race_drop);
    if (after_take >= -1 && after_take <= 1) begin
      race_cases[$sformatf("abort at take %0d", after_take)] = 1'b1;
    end
    if (after_take > 1 && first_after >= -1 && first_after <= 2) begin
      race_cases[$sformatf("first beat at abort %0d", first_after)] = 1'b1;
    end
  endfunction

  task automatic check_load(int engine, load_beat_t beat);
    int line_epoch;
    int expected_engine;
    int column;
    int first;
    int last;
    int drop;
    logic [LIFT_MAX*APP_W-1:0] app;
    do begin
      if ($fscanf(
              loads_fd,
              "%d %d %d %d %d %d %h",
              line_epoch,
              expected_engine,
              column,
              first,
              last,
              drop,
              app
          ) != 7) begin
        fail("unexpected load beat");
      end
    end while (line_epoch < epoch);
    if (drop == 2) begin
      if (!race_active || int'(beat.cmd.job) != race_job) begin
        fail("race load outside its race");
      end
      if (beat.first) begin
        race_zero  = race_abort >= 0 && race_abort <= race_take;
        race_drop  = race_zero || (race_abort >= 0 && cycle > race_abort + 1);
        race_first = cycle;
      end
      drop = int'(race_drop);
      if (race_zero) begin
        app = '0;
      end
    end
    if (line_epoch != epoch || engine != expected_engine || beat.column != 6'(column) ||
        beat.first != first[0] || beat.last != last[0] || beat.drop != drop[0] || beat.app != app) begin
      for (int lane = 0; lane < LIFT_MAX; lane++) begin
        if (beat.app[lane*8+:8] != app[lane*8+:8]) begin
          $display("  lane %0d: got %0d, expected %0d", lane, $signed(beat.app[lane*8+:8]),
                   $signed(app[lane*8+:8]));
        end
      end
      fail($sformatf(
           "load beat engine %0d column %0d drop %0d of cw %0d, expected engine %0d column %0d drop %0d",
           engine,
           beat.column,
           beat.drop,
           beat.cmd.cw,
           expected_engine,
           column,
           drop
           ));
    end
    if (beat.cmd.engine != 1'(engine)) begin
      fail("load beat on the wrong engine");
    end
    load_beats_seen++;
    if (beat.last) begin
      if (start_time.size() == 0 || accept_target.size() == 0) begin
        fail("load without a command");
      end
      if (accept_target[0] && target_cycles.size() < TARGET_LOADS_MAX) begin
        target_cycles.push_back(cycle - start_time[0]);
      end
      void'(start_time.pop_front());
      if (verbose) begin
        $display("%0d: load of cw %0d done", cycle, beat.cmd.cw);
      end
      void'(accept_target.pop_front());
      if (load_all_zero && beat.app == '0) begin
        zero_loads++;
      end
      if (beat.drop) begin
        drop_loads++;
      end
      load_all_zero = 1'b1;
      loads_done++;
    end else if (beat.app != '0) begin
      load_all_zero = 1'b0;
    end
  endtask

  // HARQ read client of the DMA: requests checked, data from the memory model
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      harq_rd_req_ready  <= 1'b0;
      harq_rd_data_valid <= 1'b0;
      read_queue.delete();
    end else begin
      if (harq_rd_req_valid && harq_rd_req_ready) begin
        int line_epoch;
        longint addr;
        int beats;
        int user;
        int job;
        do begin
          if ($fscanf(reads_fd, "%d %h %d %d %d", line_epoch, addr, beats, user, job) != 5) begin
            fail("unexpected HARQ read");
          end
        end while (line_epoch < epoch);
        if (harq_rd_req.addr != addr_t'(addr) || harq_rd_req.beats != BEATS_W'(beats) ||
            harq_rd_req.user != user_t'(user) || harq_rd_req.job != job_t'(job)) begin
          fail($sformatf(
               "HARQ read %h x %0d, expected %h x %0d",
               harq_rd_req.addr,
               harq_rd_req.beats,
               addr,
               beats
               ));
        end
        for (int beat = 0; beat < beats; beat++) begin
          dma_req_t entry;
          entry.addr  = harq_rd_req.addr + addr_t'(16 * beat);
          entry.beats = BEATS_W'(beat == beats - 1);
          entry.user  = '0;
          entry.job   = '0;
          read_queue.push_back(entry);
        end
        reads_seen++;
      end
      if (harq_rd_req_valid && !read_raised && writes_pending_overlap(
              harq_rd_req.addr, harq_rd_req.beats
          )) begin
        fail("HARQ read raised while an overlapping write-back was pending");
      end
      read_raised <= harq_rd_req_valid && !harq_rd_req_ready;
      harq_rd_req_ready <= $urandom_range(0, 99) < 50;
      if (harq_rd_data_valid && harq_rd_data_ready) begin
        void'(read_queue.pop_front());
      end
      if (!(harq_rd_data_valid && !harq_rd_data_ready)) begin
        if (read_queue.size() > 0 && $urandom_range(0, 99) < 70) begin
          harq_rd_data_valid <= 1'b1;
          harq_rd_data.data <= memory.exists(
              longint'(read_queue[0].addr)
          ) ? memory[longint'(read_queue[0].addr)] : '0;
          harq_rd_data.error <= read_error.exists(longint'(read_queue[0].addr));
          harq_rd_data.last <= read_queue[0].beats[0];
        end else begin
          harq_rd_data_valid <= 1'b0;
        end
      end
    end
  end

  // write-backs offered to rate recovery whose request the DMA has not taken
  stream_t before_dma[$];
  bit read_raised = 1'b0;

  function automatic bit writes_pending_overlap(addr_t addr, int beats);
    foreach (before_dma[index]) begin
      longint start;
      longint stop;
      start = longint'(before_dma[index].addr);
      stop  = start + 16 * before_dma[index].beats;
      if (longint'(addr) < stop && start < longint'(addr) + 16 * beats) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // engine write-back streams, and the order in which rate recovery takes new ones
  int last_served = 1;
  int writeback_beat  [NUM_ENGINES];

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      last_served = 1;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (writeback_valid[engine] && writeback_ready[engine] && writeback_beat[engine] == 0) begin
          if (writeback_valid[1-engine] && writeback_beat[1-engine] == 0 &&
              engine == last_served) begin
            fail("write-back streams taken out of turn");
          end
          last_served = engine;
        end
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    int beat = 0;

    assign writeback_beat[engine] = beat;

    always @(posedge clk) begin
      if (!unit_rst_n) begin
        writeback_valid[engine] <= 1'b0;
        beat = 0;
      end else begin
        if (writeback_valid[engine] && writeback_ready[engine]) begin
          beat++;
          if (beat == streams[engine][0].beats) begin
            void'(streams[engine].pop_front());
            beat = 0;
          end
        end
        if (streams[engine].size() > 0 && (writeback_valid[engine] && !writeback_ready[engine] ||
                                           $urandom_range(
                0, 99
            ) < 75)) begin
          if (beat == 0 && !writeback_valid[engine]) begin
            bit listed;
            listed = 1'b0;
            foreach (before_dma[index]) begin
              listed |= before_dma[index].addr == streams[engine][0].addr;
            end
            if (!listed) begin
              before_dma.push_back(streams[engine][0]);
            end
          end
          writeback_valid[engine] <= 1'b1;
          writeback[engine].cmd <= '0;
          writeback[engine].cmd.harq_out_addr <= streams[engine][0].addr;
          writeback[engine].cmd.code <= CODE_W'(streams[engine][0].code);
          writeback[engine].cmd.user <= user_t'(streams[engine][0].user);
          writeback[engine].cmd.job <= job_t'(streams[engine][0].job);
          writeback[engine].cmd.engine <= 1'(engine);
          writeback[engine].data <= stream_data(streams[engine][0].seed, beat);
          writeback[engine].last <= beat == streams[engine][0].beats - 1;
        end else begin
          writeback_valid[engine] <= 1'b0;
        end
      end
    end
  end

  // HARQ write client of the DMA
  stream_t write_current;
  int write_beat = -1;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      harq_wr_req_ready  <= 1'b0;
      harq_wr_data_ready <= 1'b0;
      write_beat = -1;
    end else begin
      if (harq_wr_req_valid && harq_wr_req_ready) begin
        int found;
        found = -1;
        if (write_beat >= 0) begin
          fail("write request before the previous data ended");
        end
        foreach (expected_writes[index]) begin
          if (found < 0 && expected_writes[index].addr == harq_wr_req.addr) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf("unexpected HARQ write at %h", harq_wr_req.addr));
        end
        write_current = expected_writes[found];
        expected_writes.delete(found);
        foreach (before_dma[index]) begin
          if (before_dma[index].addr == harq_wr_req.addr) begin
            before_dma.delete(index);
            break;
          end
        end
        if (harq_wr_req.beats != BEATS_W'((code_ncb(
                write_current.code
            ) + 15) / 16) || harq_wr_req.user != user_t'(write_current.user) ||
                harq_wr_req.job != job_t'(write_current.job)) begin
          fail("HARQ write request fields");
        end
        write_beat = 0;
      end else if (harq_wr_data_valid && harq_wr_data_ready) begin
        if (write_beat < 0) begin
          fail("HARQ write data before its request");
        end
        if (harq_wr_data.data != stream_data(
                write_current.seed, write_beat
            ) || harq_wr_data.last != (write_beat == write_current.beats - 1)) begin
          fail($sformatf("HARQ write beat %0d", write_beat));
        end
        write_beat++;
        if (write_beat == write_current.beats) begin
          write_beat = -1;
          writes_done++;
        end
      end
      harq_wr_req_ready  <= !hold_writes && $urandom_range(0, 99) < 40;
      harq_wr_data_ready <= $urandom_range(0, 99) < 70;
    end
  end

  // The script drives its inputs just after the falling edge, so the design samples them at
  // the next rising edge without a race against the testbench.
  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic present_beat(llr_beat_t beat);
    if (!first_cycle_pending) begin
      while ($urandom_range(0, 99) < gap_percent) begin next_cycle();
          end
    end
    llr_valid = 1'b1;
    llr = beat;
    forever begin
      bit taken;
      @(posedge clk);
      taken = llr_ready;
      if (first_cycle_pending) begin
        if (!taken) begin
          fail("beat refused in the first cycle after reset");
        end
        first_cycle_pending = 1'b0;
      end
      @(negedge clk);
      if (taken) begin
        break;
      end
    end
    llr_valid = 1'b0;
  endtask

  function automatic llr_lane_t read_lane();
    llr_lane_t lane;
    int valid;
    int cw;
    int job;
    int extra;
    int bits;
    int column;
    int columns;
    int last;
    int rewritten;
    logic [47:0] values;
    void'($fscanf(
        script_fd,
        "%d %d %d %d %d %d %d %d %h %d",
        valid,
        cw,
        job,
        extra,
        bits,
        column,
        columns,
        last,
        values,
        rewritten
    ));
    lane.rewritten = rewritten[0];
    lane.valid = valid[0];
    lane.cw = cw_t'(cw);
    lane.job = job_t'(job);
    lane.extra = extra[0];
    lane.bits = 4'(bits);
    lane.column = COLUMN_W'(column);
    lane.columns = COLUMN_W'(columns);
    lane.last = last[0];
    lane.llr = values;
    return lane;
  endfunction

  task automatic wait_until_reports(int count);
    while (reports_seen < count) begin
      next_cycle();
    end
  endtask

  task automatic wait_until_loads(int count);
    while (loads_done < count) begin
      next_cycle();
    end
  endtask

  task automatic idle_check();
    repeat (600) next_cycle();
    if (dut.u_pages.pool_free_r != 10'(512) || dut.u_pages.pending_r != '0 ||
        dut.u_pages.scan_active_r) begin
      fail($sformatf("pages not all free when idle (%0d free)", dut.u_pages.pool_free_r));
    end
    for (int user = 0; user < NUM_USERS; user++) begin
      if (dut.u_pages.user_pages_r[user] != '0) begin
        fail($sformatf("user %0d still holds %0d pages", user, dut.u_pages.user_pages_r[user]));
      end
    end
    if (dut.u_pages.owner_valid_r != '0) begin
      fail("owner tags left set when idle");
    end
  endtask

  initial begin
    string command;
    string phase;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("outdir=%s", outdir)) begin
      outdir = ".";
    end
    script_fd  = $fopen({outdir, "/script.txt"}, "r");
    reports_fd = $fopen({outdir, "/reports.txt"}, "r");
    loads_fd   = $fopen({outdir, "/loads.txt"}, "r");
    reads_fd   = $fopen({outdir, "/reads.txt"}, "r");
    if (script_fd == 0 || reports_fd == 0 || loads_fd == 0 || reads_fd == 0) begin
      $fatal(1, "missing stimulus in %s", outdir);
    end
    for (int user = 0; user < NUM_USERS; user++) begin
      users[user].enable = 1'b1;
    end

    @(negedge clk);
    repeat (4) next_cycle();
    rst_n = 1'b1;

    // the script starts in the first cycle out of reset
    next_cycle();

    forever begin
      if ($fscanf(script_fd, "%s", command) != 1) begin
        $fatal(1, "script ended without end");
      end
      if (verbose && cycle < 40) begin
        $display("%0d: script %s", cycle, command);
      end
      case (command)
        "code": begin
          int word;
          int data;
          void'($fscanf(script_fd, "%d %d", word, data));
          code_write.valid = 1'b1;
          code_write.word  = 12'(word);
          code_write.data  = 32'(data);
          next_cycle();
          code_write.valid = 1'b0;
        end
        "quota": begin
          int user;
          int pages;
          void'($fscanf(script_fd, "%d %d", user, pages));
          users[user].quota = QUOTA_W'(pages);
        end
        "job": begin
          int job;
          int valid;
          int user;
          int stopped;
          void'($fscanf(script_fd, "%d %d %d %d", job, valid, user, stopped));
          jobs[job].valid = valid[0];
          jobs[job].user = user_t'(user);
          jobs[job].stopped = stopped[0];
        end
        "beat": begin
          llr_beat_t beat;
          beat[0] = read_lane();
          beat[1] = read_lane();
          if (beat[0].valid && beat[1].valid && beat[0].job == beat[1].job &&
              beat[0].extra != beat[1].extra) begin
            shared_beats++;
          end
          present_beat(beat);
        end
        "abort": begin
          int job;
          void'($fscanf(script_fd, "%d", job));
          abort_valid = 1'b1;
          abort_job   = job_t'(job);
          next_cycle();
          abort_valid = 1'b0;
        end
        "decode": begin
          pending_cmd_t entry;
          int after;
          int cw;
          int job;
          int user;
          int engine;
          int code;
          int rv;
          int e_len;
          int bits;
          int harq;
          longint harq_addr;
          int target;
          void'($fscanf(
              script_fd,
              "%d %d %d %d %d %d %d %d %d %d %h %d",
              after,
              cw,
              job,
              user,
              engine,
              code,
              rv,
              e_len,
              bits,
              harq,
              harq_addr,
              target
          ));
          entry.after = after;
          entry.target = target[0];
          entry.cmd = '0;
          entry.cmd.cw = cw_t'(cw);
          entry.cmd.job = job_t'(job);
          entry.cmd.user = user_t'(user);
          entry.cmd.engine = engine[0];
          entry.cmd.code = CODE_W'(code);
          entry.cmd.rv = 2'(rv);
          entry.cmd.e_len = E_W'(e_len);
          entry.cmd.bits = 4'(bits);
          entry.cmd.harq_combine = harq[0];
          entry.cmd.harq_in_addr = addr_t'(harq_addr);
          entry.cmd.harq_out_addr = addr_t'(harq_addr) + addr_t'(40'h100000);
          entry.cmd.publish = 1'b1;
          commands.push_back(entry);
        end
        "mem": begin
          longint addr;
          logic [127:0] data;
          void'($fscanf(script_fd, "%h %h", addr, data));
          memory[addr] = data;
        end
        "rderr": begin
          longint addr;
          void'($fscanf(script_fd, "%h", addr));
          read_error[addr] = 1'b1;
        end
        "writeback", "writeback_hold": begin
          stream_t stream;
          int engine;
          longint addr;
          if (command == "writeback") begin
            void'($fscanf(
                script_fd,
                "%d %h %d %d %d %d %d",
                engine,
                addr,
                stream.code,
                stream.user,
                stream.job,
                stream.beats,
                stream.seed
            ));
          end else begin
            void'($fscanf(
                script_fd, "%d %h %d %d %d", engine, addr, stream.code, stream.user, stream.job
            ));
            stream.beats = (code_ncb(stream.code) + 15) / 16;
            stream.seed  = 99;
            hold_writes  = 1'b1;
          end
          stream.addr = addr_t'(addr);
          streams[engine].push_back(stream);
          expected_writes.push_back(stream);
        end
        "writeback_release": begin
          int waited;
          waited = 0;
          while (waited < 40) begin
            next_cycle();
            if (dut.u_loader.state_r == 3'd2 && dut.u_loader.overlap) begin
              waited++;
            end
          end
          hold_writes = 1'b0;
        end
        "expect_overlap_wait": begin
          if (overlap_wait_cycles == 0) begin
            fail("no HARQ read was held back by a write-back");
          end
        end
        "wait_reports": begin
          int count;
          void'($fscanf(script_fd, "%d", count));
          wait_until_reports(count);
        end
        "wait_loads": begin
          int count;
          void'($fscanf(script_fd, "%d", count));
          wait_until_loads(count);
        end
        "wait_writes": begin
          int count;
          void'($fscanf(script_fd, "%d", count));
          while (writes_done < count) begin
            next_cycle();
          end
        end
        "idle_check": idle_check();
        "idle", "run": begin
          int count;
          void'($fscanf(script_fd, "%d", count));
          repeat (count) next_cycle();
        end
        "gaps": void'($fscanf(script_fd, "%d", gap_percent));
        "phase": begin
          void'($fscanf(script_fd, "%s", phase));
          $display("phase %s at cycle %0d", phase, cycle);
        end
        "race": begin
          pending_cmd_t entry;
          int anchor;
          int offset;
          int hold;
          int cw;
          int job;
          int user;
          int engine;
          int code;
          int rv;
          int e_len;
          int bits;
          int count;
          void'($fscanf(
              script_fd,
              "%d %d %d %d %d %d %d %d %d %d %d",
              anchor,
              offset,
              hold,
              cw,
              job,
              user,
              engine,
              code,
              rv,
              e_len,
              bits
          ));
          entry.after = 0;
          entry.target = 1'b0;
          entry.cmd = '0;
          entry.cmd.cw = cw_t'(cw);
          entry.cmd.job = job_t'(job);
          entry.cmd.user = user_t'(user);
          entry.cmd.engine = engine[0];
          entry.cmd.code = CODE_W'(code);
          entry.cmd.rv = 2'(rv);
          entry.cmd.e_len = E_W'(e_len);
          entry.cmd.bits = 4'(bits);
          entry.cmd.publish = 1'b1;
          race_active = 1'b1;
          race_job = job;
          race_hold = hold;
          race_seen = 0;
          race_abort = -1;
          race_take = -1;
          race_first = -1;
          count = loads_done;
          commands.push_back(entry);
          if (anchor == 1) begin
            while (!(load_valid[engine] && load[engine].first)) begin
              next_cycle();
            end
          end
          repeat (offset) next_cycle();
          abort_valid = 1'b1;
          abort_job   = job_t'(job);
          next_cycle();
          abort_valid = 1'b0;
          wait_until_loads(count + 1);
          if (race_abort < 0 || race_take < 0 || race_first < 0) begin
            fail("race without its abort, take or first beat");
          end
          note_race(race_abort - race_take, race_first - race_abort);
          race_active = 1'b0;
        end
        "race_check": begin
          string wanted[$] = '{
              "abort at take -1",
              "abort at take 0",
              "abort at take 1",
              "first beat at abort -1",
              "first beat at abort 0",
              "first beat at abort 1",
              "first beat at abort 2"
          };
          foreach (wanted[index]) begin
            if (!race_cases.exists(wanted[index])) begin
              fail({"the race phase missed the case ", wanted[index]});
            end
          end
          $display("race cases hit: %0d", race_cases.num());
        end
        "stall_begin": stall_window = 1'b1;
        "stall_end": stall_window = 1'b0;
        "reset": begin
          int count;
          void'($fscanf(script_fd, "%d", count));
          rst_n = 1'b0;
          repeat (count) next_cycle();
          epoch++;
          commands.delete();
          start_time.delete();
          accept_target.delete();
          reports_total += reports_seen;
          loads_total += loads_done;
          reports_seen = 0;
          loads_done = 0;
          rst_n = 1'b1;

          // the script goes on in the first cycle out of reset
          next_cycle();
        end
        "first_cycle": first_cycle_pending = 1'b1;
        "end": break;
        default: $fatal(1, "unknown script command %s", command);
      endcase
    end

    repeat (20) next_cycle();
    if (commands.size() != 0 || start_time.size() != 0 || expected_writes.size() != 0) begin
      fail("work left at the end");
    end
    $display("reports %0d (dropped %0d), loads %0d (all zero %0d, drop set %0d), load beats %0d",
             reports_total + reports_seen, dropped_seen, loads_total + loads_done, zero_loads,
             drop_loads, load_beats_seen);
    if (drop_loads == 0) begin
      fail("no load with drop set was seen");
    end
    $display(
        "per-codeword pass reports %0d (dropped %0d), beats with a pass and a sweep lane of one job %0d",
        extra_seen, extra_dropped_seen, shared_beats);
    if (extra_seen == 0 || extra_dropped_seen == 0 || shared_beats == 0) begin
      fail(
          "no per-codeword pass was reported, none was dropped or none shared a beat with its job");
    end
    $display("rewritten codewords reported %0d, their pages freed by the idle checks",
             rewritten_seen);
    if (rewritten_seen != 3) begin
      fail($sformatf("%0d rewritten codewords reported, want 3", rewritten_seen));
    end
    $display("HARQ reads %0d, HARQ writes %0d, reads held by overlap %0d cycles", reads_seen,
             writes_done, overlap_wait_cycles);
    $display("sweep stalls in the full-rate phase: %0d cycles", stall_cycles);
    if (target_cycles.size() > 0) begin
      longint total;
      longint low;
      longint high;
      total = 0;
      low   = target_cycles[0];
      high  = target_cycles[0];
      foreach (target_cycles[index]) begin
        total += target_cycles[index];
        low  = (target_cycles[index] < low) ? target_cycles[index] : low;
        high = (target_cycles[index] > high) ? target_cycles[index] : high;
      end
      $display("load cycles per codeword, target code E = 3072: min %0d, mean %0d, max %0d", low,
               total / target_cycles.size(), high);
    end
    if (stall_cycles != 0) begin
      fail("the sweep stalled in the full-rate phase");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
