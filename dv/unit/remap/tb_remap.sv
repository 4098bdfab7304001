module tb_remap;
  import bnc_pkg::*;
  import bnc_detect_pkg::*;

  localparam int MAX_STREAMS = 64;
  localparam int MAX_COLUMNS = 40;
  localparam int PHASES = 5;
  localparam int PHASE_SMALL = 4;
  localparam int PHASE_RESET = 1;
  localparam int PHASE_RATE = 3;
  localparam int EVENT_RELEASE = 1;
  localparam int EVENT_ABORT = 2;
  localparam int TIMEOUT = 400000;

  typedef struct {
    int phase;
    int engine;
    int cw;
    int job;
    int nb;
    int event_kind;
    int event_count;
    int flipped;
    int version;
    int writes;
    int first_write;
  } stream_t;

  typedef struct {
    int slot;
    int sc;
    int layer;
    logic [21:0] data;
  } write_t;

  // remapper and soft store
  `include "bnc_remap_harness.svh"

  // stimulus tables
  stream_t streams[MAX_STREAMS];
  logic [LIFT_MAX*APP_W-1:0] beats[MAX_STREAMS][MAX_COLUMNS];
  write_t expected[$];
  int stream_count;
  int cw_stream[NUM_CW];
  cw_start_t start_table[NUM_CW];
  int engine_list[PHASES][NUM_ENGINES][$];
  string outdir;
  int seed;
  int cycle = 0;
  int phase = 0;
  int read_percent = 30;

  // engine models
  int engine_position[NUM_ENGINES];
  int engine_beat[NUM_ENGINES];
  int engine_gap[NUM_ENGINES];
  int gap_max = 2;
  int stream_gap_max = 30;

  // The unit registers its reset, so it enters and leaves reset one cycle after rst_n.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  // checker state
  int order[$];
  int written[MAX_STREAMS];
  int published[MAX_STREAMS];
  int last_write_cycle;
  int checked_writes = 0;
  int checked_publishes = 0;
  int flipped_publishes = 0;
  int dropped_publishes = 0;

  // figures
  int rate_offered = 0;
  int rate_taken = 0;
  int rate_first_publish = -1;
  int rate_last_publish = -1;
  int rate_publishes = 0;
  int last_beat_cycle[MAX_STREAMS];
  int first_beat_cycle[MAX_STREAMS];
  int intake_min = 1 << 30;
  int intake_max = 0;
  int first_write_latency = -1;
  int first_write_cycle[MAX_STREAMS];
  int last_write_of[MAX_STREAMS];
  int job_lift[NUM_JOBS];
  int code_lift[NUM_CODES];

  function automatic int lift_of(int job);
    return job_lift[job];
  endfunction
  int publish_latency = -1;

  function automatic int next_random(int range);
    return int'($urandom % range);
  endfunction

  task automatic load_files();
    int fd;
    int count;
    int values[16];
    fd = $fopen({outdir, "/codes.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    for (int code = 0; code < count; code++) begin
      int lift, nb, k0[4];
      void'($fscanf(fd, "%d %d %d %d %d %d", lift, nb, k0[0], k0[1], k0[2], k0[3]));
      code_lift[code] = lift;
      @(negedge clk);
      code_write = '{
          valid: 1'b1,
          word: 12'(code * 512),
          data: 32'((lift << 16) | (nb << 8) | 4)
      };
      @(negedge clk);
      code_write = '{valid: 1'b1, word: 12'(code * 512 + 2), data: 32'((k0[1] << 16) | k0[0])};
      @(negedge clk);
      code_write = '{valid: 1'b1, word: 12'(code * 512 + 3), data: 32'((k0[3] << 16) | k0[2])};
    end
    @(negedge clk);
    code_write = '0;
    $fclose(fd);

    fd = $fopen({outdir, "/jobs.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    jobs = '0;
    for (int job = 0; job < count; job++) begin
      for (int index = 0; index < 15; index++) void'($fscanf(fd, "%d", values[index]));
      jobs[job].valid = 1'b1;
      jobs[job].modulation = modulation_e'(values[0] / 2 - 1);
      jobs[job].code = CODE_W'(values[1]);
      job_lift[job] = code_lift[values[1]];
      jobs[job].rv = 2'(values[2]);
      jobs[job].columns = COLUMN_W'(values[3]);
      jobs[job].layer_mask = 4'(values[4]);
      jobs[job].last_range = 2'(values[5]);
      jobs[job].release_due = values[6] != 0;
      for (int r = 0; r < NUM_RANGES; r++) begin
        jobs[job].ranges[r].first = SC_W'(values[7+2*r]);
        jobs[job].ranges[r].last  = SC_W'(values[8+2*r]);
      end
    end
    $fclose(fd);

    fd = $fopen({outdir, "/starts.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    cw_soft = '0;
    for (int index = 0; index < count; index++) begin
      int cw, slot, symbol, sc, layer, version, lane;
      void'($fscanf(fd, "%d %d %d %d %d %d", cw, slot, symbol, sc, layer, version));
      // records go in on both lanes, some in the same cycle
      lane = index % 2;
      if (lane == 0) begin
        @(negedge clk);
        start_valid = '0;
      end
      start_valid[lane] = 1'b1;
      start_wr[lane] = '{
          cw: cw_t'(cw),
          start: '{slot: slot_t'(slot), symbol: 4'(symbol), sc: sc_t'(sc), layer: 2'(layer)}
      };
      cw_soft[cw] = '{state: SOFT_NONE, version: 1'(version)};
      start_table[cw] = start_wr[lane].start;
    end
    @(negedge clk);
    start_valid = '0;
    $fclose(fd);

    fd = $fopen({outdir, "/streams.txt"}, "r");
    void'($fscanf(fd, "%d", stream_count));
    for (int index = 0; index < stream_count; index++) begin
      stream_t s;
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          s.phase,
          s.engine,
          s.cw,
          s.job,
          s.nb,
          s.event_kind,
          s.event_count,
          s.flipped,
          s.version,
          s.writes
      ));
      s.first_write = expected.size();
      for (int column = 0; column < s.nb; column++) void'($fscanf(fd, "%h", beats[index][column]));
      for (int n = 0; n < s.writes; n++) begin
        write_t w;
        void'($fscanf(fd, "%d %d %d %h", w.slot, w.sc, w.layer, w.data));
        expected.push_back(w);
      end
      streams[index]  = s;
      cw_stream[s.cw] = index;
      engine_list[s.phase][s.engine].push_back(index);
    end
    $fclose(fd);
  endtask

  // engines
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      int index;
      ext_valid[engine] = 1'b0;
      ext[engine] = '0;
      if (engine_position[engine] < engine_list[phase][engine].size() && engine_gap[engine] == 0) begin
        index = engine_list[phase][engine][engine_position[engine]];
        ext_valid[engine] = 1'b1;
        ext[engine].cw = cw_t'(streams[index].cw);
        ext[engine].job = job_t'(streams[index].job);
        ext[engine].column = 6'(engine_beat[engine]);
        ext[engine].last = engine_beat[engine] == streams[index].nb - 1;
        ext[engine].extrinsic = beats[index][engine_beat[engine]];
      end
    end
  end

  always @(posedge clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!rst_n) begin
        engine_beat[engine] <= 0;
        engine_gap[engine]  <= 0;
      end else if (ext_valid[engine] && ext_ready[engine]) begin
        if (ext[engine].last) begin
          last_beat_cycle[cw_stream[ext[engine].cw]] <= cycle;
          engine_beat[engine] <= 0;
          engine_position[engine] <= engine_position[engine] + 1;
          engine_gap[engine] <= stream_gap_max == 0 ? 0 : next_random(stream_gap_max + 1);
        end else begin
          engine_beat[engine] <= engine_beat[engine] + 1;
          engine_gap[engine]  <= gap_max == 0 ? 0 : next_random(gap_max + 1);
        end
      end else if (engine_gap[engine] > 0) begin
        engine_gap[engine] <= engine_gap[engine] - 1;
      end
    end
  end

  // detector reads that hold writes back
  always @(posedge clk) begin
    rd_valid <= rst_n && next_random(100) < read_percent;
    rd_slot <= slot_t'(next_random(NUM_SLOTS));
    rd_sc <= sc_t'(next_random(SC_MAX));
    rd_version <= 4'(next_random(16));
  end

  // Release and abort come in the cycle of the stream's n-th write. The remapper sees them one
  // cycle later, so the writes after the n-th and the flip are dropped.
  always @(negedge clk) begin
    int index;
    if (rst_n && phase != PHASE_RESET && wr_valid && wr_ready && order.size() != 0) begin
      index = order[0];
      if (streams[index].event_kind != 0 && written[index] + 1 == streams[index].event_count) begin
        if (streams[index].event_kind == EVENT_RELEASE) jobs[streams[index].job].release_due = 1'b1;
        else cw_soft[streams[index].cw].state = SOFT_ABORTED;
      end
    end
  end

  // checker
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!unit_rst_n) begin
      if (wr_valid || publish_valid || ext_ready != '0) $fatal(1, "output active in reset");
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (phase == PHASE_RATE && ext_valid[engine]) rate_offered++;
        if (ext_valid[engine] && ext_ready[engine]) begin
          if (phase == PHASE_RATE) rate_taken++;
          if (ext[engine].column == 0) begin
            order.push_back(cw_stream[ext[engine].cw]);
            first_beat_cycle[cw_stream[ext[engine].cw]] = cycle;
          end
          if (ext[engine].last && phase == PHASE_RATE) begin
            int span;
            span = cycle - first_beat_cycle[cw_stream[ext[engine].cw]] + 1;
            if (span < intake_min) intake_min = span;
            if (span > intake_max) intake_max = span;
          end
        end
      end

      if (wr_valid && wr_ready && phase != PHASE_RESET) begin
        int index;
        write_t w;
        if (order.size() == 0) $fatal(1, "write with no stream taken");
        index = order[0];
        if (written[index] >= streams[index].writes)
          $fatal(
              1,
              "stream %0d (cw %0d): write %0d beyond the %0d expected",
              index,
              streams[index].cw,
              written[index],
              streams[index].writes
          );
        w = expected[streams[index].first_write+written[index]];
        if (int'(wr_slot) != w.slot || int'(wr_sc) != w.sc || int'(wr_layer) != w.layer ||
            wr_version != 1'(streams[index].version) || wr_data !== w.data)
          $fatal(
              1,
              "stream %0d (cw %0d) write %0d: %0d %0d %0d v%0d %h, expected %0d %0d %0d v%0d %h",
              index,
              streams[index].cw,
              written[index],
              wr_slot,
              wr_sc,
              wr_layer,
              wr_version,
              wr_data,
              w.slot,
              w.sc,
              w.layer,
              streams[index].version,
              w.data
          );
        if (written[index] == 0) first_write_cycle[index] = cycle;
        if (written[index] == 0 && phase == PHASE_RATE && first_write_latency < 0)
          first_write_latency = cycle - last_beat_cycle[index];
        written[index]++;
        last_write_of[index] = cycle;
        checked_writes++;
        last_write_cycle = cycle;
      end

      if (publish_valid && phase != PHASE_RESET) begin
        int index;
        if (order.size() == 0) $fatal(1, "publish with no stream taken");
        index = order[0];
        order.pop_front();
        if (int'(publish.cw) != streams[index].cw || int'(publish.job) != streams[index].job ||
            publish.version != 1'(streams[index].version) ||
            publish.flipped != 1'(streams[index].flipped))
          $fatal(
              1,
              "stream %0d publish cw %0d job %0d v%0d flipped %0d, expected %0d %0d v%0d %0d",
              index,
              publish.cw,
              publish.job,
              publish.version,
              publish.flipped,
              streams[index].cw,
              streams[index].job,
              streams[index].version,
              streams[index].flipped
          );
        if (written[index] != streams[index].writes)
          $fatal(
              1,
              "stream %0d published after %0d of %0d writes",
              index,
              written[index],
              streams[index].writes
          );
        if (publish.flipped && cycle != last_write_cycle + 2)
          $fatal(
              1,
              "stream %0d flipped %0d cycles after its last write",
              index,
              cycle - last_write_cycle
          );
        if (publish.flipped) begin
          cw_soft[publish.cw] <= '{state: SOFT_PUBLISHED, version: publish.version};
          flipped_publishes++;
        end else begin
          dropped_publishes++;
        end
        if (phase == PHASE_RATE) begin
          if (rate_first_publish < 0) rate_first_publish = cycle;
          rate_last_publish = cycle;
          rate_publishes++;
          if (publish_latency < 0) publish_latency = cycle - last_beat_cycle[index];
        end
        published[index] = 1;
        checked_publishes++;
      end
    end
  end

  function automatic bit phase_done(int which);
    for (int index = 0; index < stream_count; index++) begin
      if (streams[index].phase == which && !published[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_phase(int which);
    int start;
    start = cycle;
    while (!phase_done(
        which
    )) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) $fatal(1, "phase %0d did not finish", which);
    end
    repeat (10) @(posedge clk);
    if (order.size() != 0) $fatal(1, "phase %0d left %0d streams open", which, order.size());
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    code_write = '0;
    start_valid = '0;
    start_wr = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) engine_position[engine] = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    load_files();

    // random streams with reads holding writes back
    phase = 0;
    wait_phase(0);
    $display("phase 0: %0d writes and %0d publish reports checked", checked_writes,
             checked_publishes);

    // reset in the middle of a stream
    phase = PHASE_RESET;
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    order.delete();
    phase = 2;
    for (int engine = 0; engine < NUM_ENGINES; engine++) engine_position[engine] = 0;
    @(negedge clk);
    if (ext_valid == '0) $fatal(1, "no beat waiting for the first cycle after reset");
    rst_n = 1'b1;
    @(negedge clk);
    if ((ext_valid & ext_ready) == '0) $fatal(1, "beat in the first cycle after reset not taken");

    // reset forgets which lane holds a record, so the records are written again
    begin
      int rewrite[$];
      for (int which = 2; which < PHASES; which++) begin
        for (int position = 0; position < MAX_STREAMS; position++) begin
          for (int engine = 0; engine < NUM_ENGINES; engine++) begin
            if (position < engine_list[which][engine].size())
              rewrite.push_back(engine_list[which][engine][position]);
          end
        end
      end
      for (int n = 0; n < rewrite.size(); n += 2) begin
        @(negedge clk);
        start_valid = '0;
        for (int lane = 0; lane < LLR_LANES; lane++) begin
          if (n + lane < rewrite.size()) begin
            start_valid[lane] = 1'b1;
            start_wr[lane] = '{
                cw: cw_t'(streams[rewrite[n+lane]].cw),
                start: start_table[streams[rewrite[n+lane]].cw]
            };
          end
        end
      end
    end
    @(negedge clk);
    start_valid = '0;
    wait_phase(2);
    $display("phase 2: %0d writes and %0d publish reports checked", checked_writes,
             checked_publishes);

    // back-to-back target streams with no reads
    read_percent = 0;
    gap_max = 0;
    stream_gap_max = 0;
    @(negedge clk);
    phase = PHASE_RATE;
    for (int engine = 0; engine < NUM_ENGINES; engine++) engine_position[engine] = 0;
    wait_phase(PHASE_RATE);
    $display(
        "intake: %0d beats taken in %0d engine-cycles offered, a stream of 24 beats taken in %0d to %0d cycles",
        rate_taken, rate_offered, intake_min, intake_max);
    $display("steady state: %0d cycles per stream of 384 resource elements",
             (rate_last_publish - rate_first_publish) / (rate_publishes - 1));
    $display("first stream: last beat to first write %0d cycles, to publish %0d cycles",
             first_write_latency, publish_latency);

    // small liftings at 256-QAM
    @(negedge clk);
    phase = PHASE_SMALL;
    for (int engine = 0; engine < NUM_ENGINES; engine++) engine_position[engine] = 0;
    wait_phase(PHASE_SMALL);
    for (int index = 0; index < stream_count; index++) begin
      if (streams[index].phase == PHASE_SMALL)
        $display(
            "lifting %0d, 256-QAM: %0d writes in %0d cycles",
            lift_of(
                streams[index].job
            ),
            streams[index].writes,
            last_write_of[index] - first_write_cycle[index] + 1
        );
    end

    if (checked_publishes != stream_count - 4) $fatal(1, "%0d publish reports", checked_publishes);
    $display("%0d writes, %0d flips, %0d dropped publish reports", checked_writes,
             flipped_publishes, dropped_publishes);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * 2000000);
    $fatal(1, "watchdog");
  end

endmodule
