module tb_detect_sweep;
  import bnc_pkg::*;
  import bnc_detect_pkg::*;

  localparam int MAX_FRAMES = 4;
  localparam int MAX_BEATS = 4096;
  localparam int MAX_DONE = 64;
  localparam int MAX_OWNER = 8192;
  localparam int MAX_START = 512;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_AFTER_BEATS = 150;
  localparam int RESET_CYCLES = 4;
  localparam int WEIGHT_DELAY = 150;
  localparam int WEIGHT_GAP = 20;
  localparam int LANE_W = $bits(det_lane_t);
  localparam int ENTRY_W = $bits(weight_entry_t);
  localparam real ERROR_LIMIT_DB = -38.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  frame_event_t event_in;
  weight_progress_t progress;
  job_alloc_t [NUM_JOBS-1:0] jobs;
  cw_soft_t [NUM_CW-1:0] cw_soft;
  pass_cmd_t pass_cmd;
  logic pass_ready;
  logic sym_rd_valid;
  slot_t sym_rd_slot;
  sc_t sym_rd_sc;
  iq_t [NUM_ANT-1:0] sym_rd_data;
  logic weight_rd_valid;
  ring_addr_t weight_rd_entry;
  weight_entry_t weight_rd_data;
  logic soft_rd_valid;
  slot_t soft_rd_slot;
  sc_t soft_rd_sc;
  logic [NUM_LAYERS-1:0] soft_rd_version;
  soft_value_t [NUM_LAYERS-1:0] soft_rd_data;
  logic det_valid;
  logic det_ready = 1'b0;
  det_beat_t det_data;
  logic sweep_done_valid;
  sweep_done_t sweep_done;

  always #1 clk = ~clk;

  // The detector registers its reset once, so it is in reset from the cycle after rst_n falls to
  // the cycle after it rises.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  assign cw_soft = '0;
  assign pass_cmd = '0;
  assign soft_rd_data = '0;

  // every slot holds the symbol of its own number until the guard case starts a new one
  slot_mark_t [NUM_SLOTS-1:0] slot_marks;
  int guard_slot;
  int guard_after;
  int guard_lanes_expected;
  int guard_lanes = 0;
  int zero_noise_expected;
  int zero_noise_lanes = 0;
  int guard_set = 0;

  bnc_detector u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_event           (event_in),
      .i_slot_marks      (slot_marks),
      .i_weight_progress (progress),
      .i_jobs            (jobs),
      .i_cw_soft         (cw_soft),
      .i_pass_valid      (1'b0),
      .o_pass_ready      (pass_ready),
      .i_pass            (pass_cmd),
      .o_sym_rd_valid    (sym_rd_valid),
      .o_sym_rd_slot     (sym_rd_slot),
      .o_sym_rd_sc       (sym_rd_sc),
      .i_sym_rd_data     (sym_rd_data),
      .o_weight_rd_valid (weight_rd_valid),
      .o_weight_rd_entry (weight_rd_entry),
      .i_weight_rd_data  (weight_rd_data),
      .o_soft_rd_valid   (soft_rd_valid),
      .o_soft_rd_slot    (soft_rd_slot),
      .o_soft_rd_sc      (soft_rd_sc),
      .o_soft_rd_version (soft_rd_version),
      .i_soft_rd_data    (soft_rd_data),
      .o_det_valid       (det_valid),
      .i_det_ready       (det_ready),
      .o_det_data        (det_data),
      .o_sweep_done_valid(sweep_done_valid),
      .o_sweep_done      (sweep_done)
  );

  // scenario and expected results from gen.py
  string outdir;
  int frame_count = 0;
  int late_stop_job = -1;
  int late_stop_wait = 0;
  int frame_id[MAX_FRAMES];
  int frame_sc[MAX_FRAMES];
  int frame_layers[MAX_FRAMES];
  int frame_symbols[MAX_FRAMES];
  int frame_base[MAX_FRAMES];
  int frame_interval[MAX_FRAMES];
  int frame_slot[MAX_FRAMES];
  logic [127:0] sym_ring[NUM_SLOTS][SC_MAX];
  logic [ENTRY_W-1:0] weight_source[RING_ENTRIES];
  logic [LANE_W-1:0] expected_lane[2*MAX_BEATS];
  bit reference_valid[2*MAX_BEATS];
  real reference_re[2*MAX_BEATS];
  real reference_im[2*MAX_BEATS];
  int beat_count = 0;
  int done_count = 0;
  sweep_done_t expected_done[MAX_DONE];
  int owner_count = 0;
  int owner_slot[MAX_OWNER];
  int owner_sc[MAX_OWNER];
  logic [OWNER_WORD_W-1:0] owner_word[MAX_OWNER];
  int start_count = 0;
  int start_cw[MAX_START];
  cw_start_t start_record[MAX_START];

  int job_column[NUM_JOBS];

  `include "bnc_detect_jobs.svh"

  task automatic load();
    int handle;
    int values[20];
    logic [ENTRY_W-1:0] entry;
    logic [127:0] samples;
    logic [LANE_W-1:0] lanes[2];
    real re;
    real im;
    int valid;
    logic [OWNER_WORD_W-1:0] word;

    handle = $fopen({outdir, "/scenario.txt"}, "r");
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6]
    ) == 7) begin
      frame_id[frame_count] = values[0];
      frame_sc[frame_count] = values[1];
      frame_layers[frame_count] = values[2];
      frame_symbols[frame_count] = values[3];
      frame_base[frame_count] = values[4];
      frame_interval[frame_count] = values[5];
      frame_slot[frame_count] = values[6];
      frame_count++;
    end
    $fclose(handle);

    load_jobs({outdir, "/jobs.txt"}, jobs, job_column);
    for (int index = 0; index < NUM_JOBS; index++) begin
      jobs[index].stopped = job_column[index] == 1;
      if (job_column[index] == 2) late_stop_job = index;
    end

    handle = $fopen({outdir, "/symbols.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %h", values[0], values[1], samples
    ) == 3) begin
      sym_ring[values[0]][values[1]] = samples;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/weights.txt"}, "r");
    while ($fscanf(
        handle, "%d %h", values[0], entry
    ) == 2) begin
      weight_source[values[0]] = entry;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/rewrite.txt"}, "r");
    if ($fscanf(handle, "%d %d %d", guard_slot, guard_after, guard_lanes_expected) != 3) begin
      $fatal(1, "short rewrite file");
    end
    $fclose(handle);

    handle = $fopen({outdir, "/zero_noise.txt"}, "r");
    if ($fscanf(handle, "%d", zero_noise_expected) != 1) $fatal(1, "short zero-noise file");
    $fclose(handle);

    handle = $fopen({outdir, "/beats.hex"}, "r");
    while ($fscanf(
        handle, "%h %h", lanes[0], lanes[1]
    ) == 2) begin
      expected_lane[2*beat_count]   = lanes[0];
      expected_lane[2*beat_count+1] = lanes[1];
      beat_count++;
    end
    $fclose(handle);

    for (int beat = 0; beat < beat_count; beat++) begin
      det_lane_t lane;
      lane = expected_lane[2*beat];
      if (int'(jobs[lane.job].frame_id) == frame_id[0]) frame0_beats++;
    end

    handle = $fopen({outdir, "/reference.txt"}, "r");
    for (int lane = 0; lane < 2 * beat_count; lane++) begin
      if ($fscanf(handle, "%d %f %f", valid, re, im) != 3) $fatal(1, "short reference file");
      reference_valid[lane] = valid != 0;
      reference_re[lane] = re;
      reference_im[lane] = im;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/done.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %d", values[0], values[1], values[2]
    ) == 3) begin
      expected_done[done_count] = '{
          frame_id: frame_id_t'(values[0]),
          symbol: SYMBOL_W'(values[1]),
          slot: slot_t'(values[2])
      };
      done_count++;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/owner.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %h", values[0], values[1], word
    ) == 3) begin
      owner_slot[owner_count] = values[0];
      owner_sc[owner_count]   = values[1];
      owner_word[owner_count] = word;
      owner_count++;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/start.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %d %d %d", values[0], values[1], values[2], values[3], values[4]
    ) == 5) begin
      start_cw[start_count] = values[0];
      start_record[start_count] = '{
          slot: slot_t'(values[1]),
          symbol: SYMBOL_W'(values[2]),
          sc: sc_t'(values[3]),
          layer: LAYER_W'(values[4])
      };
      start_count++;
    end
    $fclose(handle);
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    load();
    void'($urandom(32'd2718));
  end

  function automatic int frame_of_slot(int slot);
    for (int frame = 0; frame < frame_count; frame++) begin
      for (int symbol = 0; symbol < frame_symbols[frame]; symbol++) begin
        if ((frame_slot[frame] + symbol) % NUM_SLOTS == slot) return frame;
      end
    end
    return -1;
  endfunction

  // Until the weight path writes again, the report stays invalid but names the lost frame as
  // complete. Its fields must be ignored, or the lost frame is swept with unwritten weights.
  function automatic weight_progress_t idle_report();
    weight_progress_t report;
    report = '0;
    for (int frame = 0; frame < frame_count; frame++) begin
      if (late_stop_job >= 0 && frame_id[frame] == int'(jobs[late_stop_job].frame_id)) begin
        report.frame_id = frame_id_t'(frame_id[frame]);
        report.base = ring_addr_t'(frame_base[frame]);
        report.written = sc_t'(frame_sc[frame]);
        report.complete = 1'b1;
      end
    end
    return report;
  endfunction

  // events of one run, the second run starts with a SYMBOL_DONE in its first cycle
  function automatic frame_event_t event_at(int run, int run_cycle);
    frame_event_t result;
    int time_slot;
    result = '0;
    time_slot = (run == 1) ? 2 : 0;
    for (int frame = 0; frame < frame_count; frame++) begin
      if (!(run == 2 && frame == 0) && run_cycle == time_slot - 2) begin
        result.valid = 1'b1;
        result.kind  = EVENT_FRAME_START;
      end
      for (int symbol = 1; symbol <= frame_symbols[frame]; symbol++) begin
        if (run_cycle == time_slot) begin
          result.valid  = 1'b1;
          result.kind   = EVENT_SYMBOL_DONE;
          result.symbol = SYMBOL_W'(symbol);
          result.slot   = slot_t'((frame_slot[frame] + symbol - 1) % NUM_SLOTS);
        end
        time_slot += 3;
      end
      if (result.valid && result.cfg.frame_id == '0) begin
        result.cfg.frame_id = frame_id_t'(frame_id[frame]);
        result.cfg.num_sc = sc_t'(frame_sc[frame]);
        result.cfg.num_layers = 3'(frame_layers[frame]);
        result.cfg.num_symbols = SYMBOL_W'(frame_symbols[frame]);
      end
      time_slot += 6;
    end
    return result;
  endfunction

  // Behavioural rings. Data is valid only in the cycle SYMBOL_RD_LATENCY and WEIGHT_RD_LATENCY
  // after the read and random in every other cycle, so a capture in the wrong cycle fails.
  logic [127:0] sym_pipe_r[SYMBOL_RD_LATENCY];
  logic [SYMBOL_RD_LATENCY-1:0] sym_valid_r = '0;
  logic [ENTRY_W-1:0] weight_pipe_r[WEIGHT_RD_LATENCY];
  logic [WEIGHT_RD_LATENCY-1:0] weight_valid_r = '0;
  logic [ENTRY_W+127:0] noise_r;
  bit weight_written[RING_ENTRIES];

  always @(posedge clk) begin
    for (int word = 0; word < (ENTRY_W + 159) / 32; word++) noise_r[word*32+:32] <= $urandom;
    sym_pipe_r[0] <= sym_ring[sym_rd_slot][sym_rd_sc];
    sym_valid_r <= {sym_valid_r[SYMBOL_RD_LATENCY-2:0], sym_rd_valid};
    for (int stage = 1; stage < SYMBOL_RD_LATENCY; stage++) sym_pipe_r[stage] <= sym_pipe_r[stage-1];
    weight_pipe_r[0] <= weight_written[weight_rd_entry] ? weight_source[weight_rd_entry] : 'x;
    weight_valid_r <= {weight_valid_r[WEIGHT_RD_LATENCY-2:0], weight_rd_valid};
    for (int stage = 1; stage < WEIGHT_RD_LATENCY; stage++)
      weight_pipe_r[stage] <= weight_pipe_r[stage-1];
  end

  assign sym_rd_data = sym_valid_r[SYMBOL_RD_LATENCY-1] ? sym_pipe_r[SYMBOL_RD_LATENCY-1] :
      noise_r[127:0];
  assign weight_rd_data = weight_valid_r[WEIGHT_RD_LATENCY-1] ?
      weight_pipe_r[WEIGHT_RD_LATENCY-1] : noise_r[ENTRY_W+127:128];

  // RAM contents, copied through the generate scopes
  logic peek = 1'b0;
  logic [OWNER_WORD_W-1:0] owner_copy[NUM_SLOTS][SC_MAX];
  logic [START_W-1:0] start_copy[LLR_LANES][NUM_CW];

  // test state
  int cycle = 0;
  int run = 1;
  int run_cycle = -100;
  int reset_left = 0;
  int beats_seen = 0;
  int dones_seen = 0;
  int reset_cycle = 0;
  int first_after_reset = 0;
  real error_power = 0.0;
  int elements = 0;
  bit announced[NUM_SLOTS];
  int last_read_cycle[NUM_SLOTS];
  int first_read_cycle[NUM_SLOTS];
  int read_count[NUM_SLOTS];
  int weight_frame = 0;
  int weight_count = 0;
  int weight_timer = WEIGHT_DELAY;
  int stall_cycles = 0;
  int finished = 0;
  int frame0_beats = 0;
  int latency_cycle = 0;
  logic rst_next;

  task automatic check_beat();
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      det_lane_t got;
      det_lane_t want;
      got  = det_data[lane];
      want = expected_lane[2*beats_seen+lane];
      // a rewritten lane's arithmetic comes from no read and is not checked
      if (want.rewritten) begin
        want.s_re  = got.s_re;
        want.s_im  = got.s_im;
        want.bias  = got.bias;
        want.noise = got.noise;
        guard_lanes++;
      end
      if (got !== want) begin
        $display("run %0d beat %0d lane %0d", run, beats_seen, lane);
        $display(
            "  got  valid %0d cw %0d job %0d bits %0d column %0d/%0d last %0d s %0d %0d bias %0d noise %0d",
            got.valid, got.cw, got.job, got.bits, got.column, got.columns, got.last, got.s_re,
            got.s_im, got.bias, got.noise);
        $display(
            "  want valid %0d cw %0d job %0d bits %0d column %0d/%0d last %0d s %0d %0d bias %0d noise %0d",
            want.valid, want.cw, want.job, want.bits, want.column, want.columns, want.last,
            want.s_re, want.s_im, want.bias, want.noise);
        $fatal(1, "detector lane mismatch");
      end
      if (run == 2 && want.valid && !want.rewritten && want.noise == '0) zero_noise_lanes++;
      if (run == 2 && reference_valid[2*beats_seen+lane] && !want.rewritten) begin
        error_power += (real'(got.s_re) / 4096.0 - reference_re[2*beats_seen+lane]) ** 2 +
            (real'(got.s_im) / 4096.0 - reference_im[2*beats_seen+lane]) ** 2;
        elements++;
      end
    end
  endtask

  task automatic final_checks();
    int failures;
    logic [OWNER_WORD_W-1:0] word;
    cw_start_t record;
    int lane;
    failures = 0;
    for (int index = 0; index < owner_count; index++) begin
      word = owner_copy[owner_slot[index]][owner_sc[index]];
      if (word !== owner_word[index]) begin
        $display("owner map slot %0d sc %0d: got %h want %h", owner_slot[index], owner_sc[index],
                 word, owner_word[index]);
        failures++;
      end
    end
    for (int index = 0; index < start_count; index++) begin
      lane   = int'(u_dut.u_cw_start.lane_r[start_cw[index]]);
      record = start_copy[lane][start_cw[index]];
      if (record !== start_record[index]) begin
        $display("start of codeword %0d: got %p want %p", start_cw[index], record,
                 start_record[index]);
        failures++;
      end
    end
    if (failures != 0) $fatal(1, "%0d owner map or start record mismatches", failures);
  endtask

  // RAM contents, copied through the generate scopes

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_owner_peek
    always @(posedge peek) begin
      for (int sc = 0; sc < SC_MAX; sc++) begin
        owner_copy[slot][sc] = u_dut.u_owner_map.g_slot[slot].u_ram.mem[sc];
      end
    end
  end

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_start_peek
    always @(posedge peek) begin
      for (int cw = 0; cw < NUM_CW; cw++) begin
        start_copy[lane][cw] = u_dut.u_cw_start.g_lane[lane].u_ram.mem[cw];
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: run %0d, %0d of %0d beats, %0d of %0d sweeps done", run, beats_seen,
             beat_count, dones_seen, done_count);
    end

    // outputs stay quiet in reset
    if (!unit_rst_n && cycle > 1 && (det_valid || sym_rd_valid || weight_rd_valid || sweep_done_valid)) begin
      $fatal(1, "output active during reset");
    end
    if (soft_rd_valid) begin
      $fatal(1, "soft-store read without a pass");
    end

    if (!unit_rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_marks[slot] <= '{writing: 1'b0, number: sequence_t'(slot)};
      end
      guard_set = 0;
    end

    if (unit_rst_n) begin
      // ring reads
      if (sym_rd_valid != weight_rd_valid) $fatal(1, "ring reads not paired");
      if (sym_rd_valid) begin
        int frame;
        int offset;
        frame = frame_of_slot(int'(sym_rd_slot));
        if (!announced[sym_rd_slot])
          $fatal(1, "read of slot %0d before its symbol was done", sym_rd_slot);
        offset = (int'(weight_rd_entry) - frame_base[frame] + RING_ENTRIES) % RING_ENTRIES;
        if (offset != int'(sym_rd_sc))
          $fatal(1, "weight entry %0d for subcarrier %0d", weight_rd_entry, sym_rd_sc);
        if (!weight_written[weight_rd_entry])
          $fatal(1, "weight entry %0d read before written", weight_rd_entry);
        if (read_count[sym_rd_slot] == 0) first_read_cycle[sym_rd_slot] = cycle;
        last_read_cycle[sym_rd_slot] = cycle;
        read_count[sym_rd_slot]++;
        // data-slot guard: after the given read the ingress starts a new symbol in the slot
        if (guard_set != 0 && int'(sym_rd_slot) == guard_slot) begin
          $fatal(1, "ring read of slot %0d under write at cycle %0d", guard_slot, cycle);
        end
        if (run == 2 && int'(sym_rd_slot) == guard_slot && read_count[sym_rd_slot] == guard_after)
        begin
          slot_marks[guard_slot] <= '{writing: 1'b1, number: sequence_t'(guard_slot + NUM_SLOTS)};
          guard_set = cycle;
        end
      end

      if (det_valid && det_ready) begin
        if (beats_seen >= beat_count) $fatal(1, "extra beat");
        if (run == 2 && beats_seen == 0) latency_cycle = cycle;
        check_beat();
        beats_seen++;
      end

      if (sweep_done_valid) begin
        if (dones_seen >= done_count || sweep_done !== expected_done[dones_seen]) begin
          $fatal(1, "unexpected sweep done %p", sweep_done);
        end
        if (cycle < last_read_cycle[sweep_done.slot] + SYMBOL_RD_LATENCY) begin
          $fatal(1, "sweep done before the last read of slot %0d returned", sweep_done.slot);
        end
        announced[sweep_done.slot] = 1'b0;
        dones_seen++;
      end
      if (run == 2 && run_cycle == 0 && det_valid !== 1'b0) begin
        $fatal(1, "stale output after reset");
      end
    end

    // weight path, one frame after another at its own pace
    if (rst_n && run_cycle >= 0 && weight_frame < frame_count) begin
      if (frame_interval[weight_frame] == 0) begin
        weight_frame++;
      end else if (weight_timer > 0) begin
        weight_timer--;
      end else begin
        weight_written[(frame_base[weight_frame]+weight_count)%RING_ENTRIES] = 1'b1;
        weight_count++;
        progress <= '{
            valid: 1'b1,
            frame_id: frame_id_t'(frame_id[weight_frame]),
            base: ring_addr_t'(frame_base[weight_frame]),
            written: sc_t'(weight_count),
            complete: weight_count == frame_sc[weight_frame]
        };
        weight_timer = frame_interval[weight_frame] - 1;
        if (weight_count == frame_sc[weight_frame]) begin
          weight_frame++;
          weight_count = 0;
          weight_timer = WEIGHT_GAP;
        end
      end
    end

    // backpressure while frame 0 is swept, except for its first beats where the latency is measured
    det_ready <= (beats_seen >= 8 && beats_seen < frame0_beats) ? ($urandom % 10) < 6 : 1'b1;

    // reset at start, and once in the middle of the first frame's sweep
    rst_next = rst_n;
    if (cycle == 4) begin
      rst_next  = 1'b1;
      run_cycle = -1;
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_next = 1'b1;
        run = 2;
        run_cycle = -1;
        beats_seen = 0;
        dones_seen = 0;
        weight_frame = 0;
        weight_count = 0;
        weight_timer = WEIGHT_DELAY;
        foreach (weight_written[entry]) weight_written[entry] = 1'b0;
        foreach (announced[slot]) announced[slot] = 1'b0;
        foreach (read_count[slot]) read_count[slot] = 0;
      end
    end else if (run == 1 && beats_seen == RESET_AFTER_BEATS && rst_n) begin
      $display("run 1: reset after %0d beats checked", beats_seen);
      rst_next = 1'b0;
      progress <= idle_report();
      reset_left = RESET_CYCLES;
    end
    rst_n <= rst_next;

    // events for the next cycle, the first one in the first cycle out of reset
    if (rst_next && rst_n) begin
      frame_event_t next_event;
      run_cycle++;
      next_event = event_at(run, run_cycle);
      event_in <= next_event;
      if (next_event.valid && next_event.kind == EVENT_SYMBOL_DONE) begin
        announced[next_event.slot] = 1'b1;
      end
    end else begin
      event_in <= '0;
    end

    // a frame whose weights never come waits until the scheduler stops its job
    if (run == 2 && late_stop_job >= 0 && beats_seen == beat_count && dones_seen == done_count - 1)
    begin
      late_stop_wait++;
      if (late_stop_wait == 300) begin
        $display("detector: stopping job %0d after %0d cycles of waiting for weights",
                 late_stop_job, late_stop_wait);
        jobs[late_stop_job].stopped <= 1'b1;
      end
    end

    if (run == 2 && beats_seen == beat_count && dones_seen == done_count && finished == 0) begin
      finished = cycle;
    end
    if (finished != 0 && cycle == finished + 40) begin
      peek <= 1'b1;
    end
    if (finished != 0 && cycle == finished + 50) begin
      real error_db;
      final_checks();
      if (guard_set == 0 || guard_lanes != guard_lanes_expected) begin
        $fatal(1, "data-slot guard: mark set at cycle %0d, %0d rewritten lanes, want %0d",
               guard_set, guard_lanes, guard_lanes_expected);
      end
      $display(
          "detector: data-slot guard: slot %0d rewritten after %0d sweep reads, %0d lanes rewritten and no later read",
          guard_slot, guard_after, guard_lanes);
      if (zero_noise_lanes != zero_noise_expected)
        $fatal(1, "%0d lanes of zero noise, want %0d", zero_noise_lanes, zero_noise_expected);
      $display("detector: %0d lanes of a dead layer with zero bias and noise matched",
               zero_noise_lanes);
      error_db = 10.0 * $log10(error_power / real'(elements));
      $display("detector: %0d beats and %0d sweep reports matched bit for bit", beat_count,
               done_count);
      $display("detector: owner map (%0d words) and %0d codeword starts matched", owner_count,
               start_count);
      $display("detector: output error %.1f dB below unit symbol power over %0d elements",
               -error_db, elements);
      for (int frame = 0; frame < frame_count; frame++) begin
        for (int symbol = 0; symbol < frame_symbols[frame]; symbol++) begin
          int slot;
          slot = (frame_slot[frame] + symbol) % NUM_SLOTS;
          if (read_count[slot] > 1) begin
            $display(
                "detector: frame %0d symbol %0d, %0d reads, %.2f cycles per read", frame_id[frame],
                symbol + 1, read_count[slot],
                real'(last_read_cycle[slot] - first_read_cycle[slot]) / real'(read_count[slot] - 1));
          end
        end
      end
      $display("detector: %0d cycles from the read of subcarrier 0 to its first beat",
               latency_cycle - first_read_cycle[frame_slot[0]]);
      if (error_db > ERROR_LIMIT_DB) $fatal(1, "detector error above the limit");
      if (late_stop_job >= 0 && late_stop_wait < 300) $fatal(1, "lost frame swept too early");
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
