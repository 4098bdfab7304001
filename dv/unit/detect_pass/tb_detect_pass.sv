module tb_detect_pass;
  import bnc_pkg::*;
  import bnc_detect_pkg::*;

  localparam int MAX_FRAMES = 4;
  localparam int MAX_SWEEP_BEATS = 2048;
  localparam int MAX_PASS_BEATS = 1024;
  localparam int MAX_PASSES = 64;
  localparam int MAX_STEPS = 64;
  localparam int MAX_GROUPS = 8;
  localparam int SC_LIMIT = 128;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int RESET_AFTER_PASS_BEATS = 60;
  localparam int RESET_CYCLES = 4;
  localparam int YIELD_LIMIT = 8;
  localparam int LATE_WEIGHT_INTERVAL = 7;
  localparam int LANE_W = $bits(det_lane_t);
  localparam int ENTRY_W = $bits(weight_entry_t);
  localparam int SOFT_WORD_W = $bits(soft_value_t);
  localparam real ERROR_LIMIT_DB = -38.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  frame_event_t event_in = '0;
  weight_progress_t progress = '0;
  job_alloc_t [NUM_JOBS-1:0] jobs;
  cw_soft_t [NUM_CW-1:0] cw_soft = '0;
  logic pass_valid = 1'b0;
  pass_cmd_t pass_cmd = '0;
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
  logic det_ready = 1'b1;
  det_beat_t det_data;
  logic sweep_done_valid;
  sweep_done_t sweep_done;
  logic pass_done_valid;
  pass_cmd_t pass_done;
  logic [LLR_LANES-1:0] cw_start_valid;
  cw_start_wr_t [LLR_LANES-1:0] cw_start;
  slot_mark_t [NUM_SLOTS-1:0] slot_marks;

  always #1 clk = ~clk;

  // The detector registers its reset once, so it is in reset from the cycle after rst_n falls to
  // the cycle after it rises. A pass offered in the first cycle of rst_n low is held, because the
  // detector can still take it.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  bnc_detector u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_event           (event_in),
      .i_slot_marks      (slot_marks),
      .i_weight_progress (progress),
      .i_jobs            (jobs),
      .i_cw_soft         (cw_soft),
      .i_pass_valid      (pass_valid),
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
      .o_sweep_done      (sweep_done),
      .o_pass_done_valid (pass_done_valid),
      .o_pass_done       (pass_done),
      .o_cw_start_valid  (cw_start_valid),
      .o_cw_start        (cw_start)
  );

  // scenario and expected results from gen.py
  string outdir;
  int frame_count = 0;
  int frame_id[MAX_FRAMES];
  int frame_sc[MAX_FRAMES];
  int frame_layers[MAX_FRAMES];
  int frame_symbols[MAX_FRAMES];
  int frame_base[MAX_FRAMES];
  int frame_slot[MAX_FRAMES];
  int frame_late[MAX_FRAMES];
  logic [127:0] sym_ring[NUM_SLOTS][SC_LIMIT];
  logic [ENTRY_W-1:0] weight_ring[RING_ENTRIES];
  logic [SOFT_WORD_W-1:0] soft_mem[NUM_SLOTS][SC_LIMIT][NUM_LAYERS][2];
  int sweep_beat_count = 0;
  logic [LANE_W-1:0] sweep_lane[2*MAX_SWEEP_BEATS];
  real sweep_ref[2*MAX_SWEEP_BEATS][4];
  int pass_beat_count = 0;
  int beat_pass[MAX_PASS_BEATS];
  int beat_step[MAX_PASS_BEATS];
  logic [LANE_W-1:0] pass_lane[MAX_PASS_BEATS][2][2];
  real pass_ref[MAX_PASS_BEATS][2][2][4];
  int pass_count = 0;
  int pass_group[MAX_PASSES];
  pass_cmd_t pass_list[MAX_PASSES];
  int flip_cw[MAX_PASSES];
  cw_soft_t flip_value[MAX_PASSES];
  int flip_after[MAX_PASSES];
  int late_step[MAX_PASSES];
  int stop_step[MAX_PASSES];
  int step_count[MAX_PASSES];
  int step_slot[MAX_PASSES][MAX_STEPS];
  int step_sc[MAX_PASSES][MAX_STEPS];
  cw_soft_t group_table[MAX_GROUPS][NUM_CW];
  int group_wait[MAX_GROUPS];
  int rewrite_after[MAX_PASSES];
  int rewrite_slot[MAX_PASSES];
  int rewrite_from[MAX_PASSES];

  int job_column[NUM_JOBS];

  `include "bnc_detect_jobs.svh"

  task automatic load();
    int handle;
    int values[20];
    logic [ENTRY_W-1:0] entry;
    logic [127:0] samples;
    logic [LANE_W-1:0] words[4];
    real numbers[20];
    int valid;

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
      frame_slot[frame_count] = values[5];
      frame_late[frame_count] = values[6];
      frame_count++;
    end
    $fclose(handle);

    load_jobs({outdir, "/jobs.txt"}, jobs, job_column);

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
      weight_ring[values[0]] = entry;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/soft.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %d %d %h", values[0], values[1], values[2], values[3], words[0]
    ) == 5) begin
      soft_mem[values[0]][values[1]][values[2]][values[3]] = SOFT_WORD_W'(words[0]);
    end
    $fclose(handle);

    handle = $fopen({outdir, "/sweep_beats.hex"}, "r");
    while ($fscanf(
        handle, "%h %h", words[0], words[1]
    ) == 2) begin
      sweep_lane[2*sweep_beat_count]   = words[0];
      sweep_lane[2*sweep_beat_count+1] = words[1];
      sweep_beat_count++;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/sweep_reference.txt"}, "r");
    for (int lane = 0; lane < 2 * sweep_beat_count; lane++) begin
      if ($fscanf(
              handle, "%d %f %f %f %f", valid, numbers[0], numbers[1], numbers[2], numbers[3]
          ) != 5)
        $fatal(1, "short sweep reference");
      sweep_ref[lane] = '{numbers[0], numbers[1], numbers[2], (valid != 0) ? numbers[3] : 0.0};
    end
    $fclose(handle);

    handle = $fopen({outdir, "/passes.txt"}, "r");
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6],
        values[7],
        values[8],
        values[9],
        values[10]
    ) == 11) begin
      pass_group[pass_count] = values[1];
      pass_list[pass_count] = '{
          cw: cw_t'(values[2]),
          job: job_t'(values[3]),
          pass: 4'(values[4])
      };
      flip_cw[pass_count] = values[5];
      flip_value[pass_count] = '{state: soft_state_e'(values[6]), version: values[7][0]};
      flip_after[pass_count] = values[8];
      late_step[pass_count] = values[9];
      stop_step[pass_count] = values[10];
      step_count[pass_count] = 0;
      pass_count++;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/pass_steps.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %d %d", values[0], values[1], values[2], values[3]
    ) == 4) begin
      step_slot[values[0]][values[1]] = values[2];
      step_sc[values[0]][values[1]]   = values[3];
      step_count[values[0]]++;
    end
    $fclose(handle);

    for (int group = 0; group < MAX_GROUPS; group++) begin
      for (int cw = 0; cw < NUM_CW; cw++) group_table[group][cw] = '0;
    end
    handle = $fopen({outdir, "/cwsoft.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %d %d", values[0], values[1], values[2], values[3]
    ) == 4) begin
      group_table[values[0]][values[1]] = '{
          state: soft_state_e'(values[2]),
          version: values[3][0]
      };
    end
    $fclose(handle);

    for (int pass = 0; pass < MAX_PASSES; pass++) rewrite_after[pass] = -1;
    handle = $fopen({outdir, "/rewrites.txt"}, "r");
    while ($fscanf(
        handle, "%d %d %d %d", values[0], values[1], values[2], values[3]
    ) == 4) begin
      rewrite_after[values[0]] = values[1];
      rewrite_slot[values[0]]  = values[2];
      rewrite_from[values[0]]  = values[3];
    end
    $fclose(handle);

    for (int group = 0; group < MAX_GROUPS; group++) group_wait[group] = 0;
    handle = $fopen({outdir, "/group_waits.txt"}, "r");
    while ($fscanf(
        handle, "%d %d", values[0], values[1]
    ) == 2) begin
      group_wait[values[0]] = values[1];
    end
    $fclose(handle);

    handle = $fopen({outdir, "/pass_beats.hex"}, "r");
    while ($fscanf(
        handle, "%d %d %h %h %h %h", values[0], values[1], words[0], words[1], words[2], words[3]
    ) == 6) begin
      beat_pass[pass_beat_count] = values[0];
      beat_step[pass_beat_count] = values[1];
      pass_lane[pass_beat_count][0] = '{words[0], words[1]};
      pass_lane[pass_beat_count][1] = '{words[2], words[3]};
      pass_beat_count++;
    end
    $fclose(handle);

    handle = $fopen({outdir, "/pass_reference.txt"}, "r");
    for (int beat = 0; beat < pass_beat_count; beat++) begin
      for (int alternative = 0; alternative < 2; alternative++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if ($fscanf(
                  handle, "%d %f %f %f %f", valid, numbers[0], numbers[1], numbers[2], numbers[3]
              ) != 5)
            $fatal(1, "short pass reference");
          pass_ref[beat][alternative][lane] = '{
              numbers[0],
              numbers[1],
              numbers[2],
              (valid != 0) ? numbers[3] : 0.0
          };
        end
      end
    end
    $fclose(handle);
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    load();
    void'($urandom(32'd3141));
  end

  // Behavioural rings and soft store. Data is valid only in the cycle SYMBOL_RD_LATENCY,
  // WEIGHT_RD_LATENCY and SOFT_RD_LATENCY after the read and random in every other cycle, so a
  // capture in the wrong cycle fails.
  logic [127:0] sym_pipe_r[SYMBOL_RD_LATENCY];
  logic [SYMBOL_RD_LATENCY-1:0] sym_valid_r = '0;
  logic [ENTRY_W-1:0] weight_pipe_r[WEIGHT_RD_LATENCY];
  logic [WEIGHT_RD_LATENCY-1:0] weight_valid_r = '0;
  soft_value_t [NUM_LAYERS-1:0] soft_pipe_r[SOFT_RD_LATENCY];
  logic [SOFT_RD_LATENCY-1:0] soft_valid_r = '0;
  logic [ENTRY_W+255:0] noise_r;

  always @(posedge clk) begin
    for (int word = 0; word < (ENTRY_W + 287) / 32; word++) noise_r[word*32+:32] <= $urandom;
    sym_pipe_r[0] <= sym_ring[sym_rd_slot][sym_rd_sc];
    sym_valid_r <= {sym_valid_r[SYMBOL_RD_LATENCY-2:0], sym_rd_valid};
    for (int stage = 1; stage < SYMBOL_RD_LATENCY; stage++) sym_pipe_r[stage] <= sym_pipe_r[stage-1];
    weight_pipe_r[0] <= weight_ring[weight_rd_entry];
    weight_valid_r <= {weight_valid_r[WEIGHT_RD_LATENCY-2:0], weight_rd_valid};
    for (int stage = 1; stage < WEIGHT_RD_LATENCY; stage++)
      weight_pipe_r[stage] <= weight_pipe_r[stage-1];
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      soft_pipe_r[0][layer] <= soft_mem[soft_rd_slot][soft_rd_sc][layer][soft_rd_version[layer]];
    end
    soft_valid_r <= {soft_valid_r[SOFT_RD_LATENCY-2:0], soft_rd_valid};
    for (int stage = 1; stage < SOFT_RD_LATENCY; stage++) soft_pipe_r[stage] <= soft_pipe_r[stage-1];
  end

  assign sym_rd_data = sym_valid_r[SYMBOL_RD_LATENCY-1] ? sym_pipe_r[SYMBOL_RD_LATENCY-1] :
      noise_r[127:0];
  assign weight_rd_data = weight_valid_r[WEIGHT_RD_LATENCY-1] ?
      weight_pipe_r[WEIGHT_RD_LATENCY-1] : noise_r[ENTRY_W+127:128];
  assign soft_rd_data = soft_valid_r[SOFT_RD_LATENCY-1] ? soft_pipe_r[SOFT_RD_LATENCY-1] :
      noise_r[ENTRY_W+128+:NUM_LAYERS*$bits(soft_value_t)];

  // test state
  int cycle = 0;
  int run = 1;
  int run_cycle = 0;
  int reset_left = 0;
  int sweep_seen = 0;
  int pass_seen = 0;
  int dones_seen = 0;
  int done_expected = 0;
  int passes_offered = 0;
  int passes_done = 0;
  int last_step_cycles[$];
  int zero_passes_timed = 0;
  int rewritten_passes_timed = 0;
  int group_current = -1;
  int read_pass = 0;
  int read_step = 0;
  int alternative[MAX_PASSES][MAX_STEPS];
  int flip_apply = -1;
  int flip_pass = -1;
  int flip_visible = -1;
  int flips_between = 0;
  int first_read[MAX_PASSES];
  int last_read[MAX_PASSES];
  int accepted_cycle[MAX_PASSES];
  int done_cycle[MAX_PASSES];
  int late_started = 0;
  int late_event_cycle = -1;
  int late_first_read = -1;
  int late_last_read = -1;
  int late_reads = 0;
  int pass_read_cycles[$];
  int guard_pass = -1;
  int guard_slot = -1;
  int guard_reads = 0;
  int guard_lanes = 0;
  int guard_done = 0;
  int stops_seen = 0;
  int late_frame = -1;
  int late_written = 0;
  int late_timer = 0;
  int late_written_cycle[SC_LIMIT];
  int late_chase_max = 0;
  int late_pass = -1;
  int progress_frame = 0;
  int progress_hold = 0;
  real error_power[4];
  real signal_power[4];
  int error_count[4];
  frame_event_t event_queue[$];
  int event_cycle[$];
  logic rst_next;

  // slots of the late frame
  function automatic bit late_slot(int slot);
    for (int frame = 0; frame < frame_count; frame++) begin
      if (frame_late[frame] != 0) begin
        for (int symbol = 0; symbol < frame_symbols[frame]; symbol++) begin
          if ((frame_slot[frame] + symbol) % NUM_SLOTS == slot) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic queue_frame(int frame, int start, bit with_start, bit with_symbols);
    frame_event_t item;
    item = '0;
    item.valid = 1'b1;
    item.cfg.frame_id = frame_id_t'(frame_id[frame]);
    item.cfg.num_sc = sc_t'(frame_sc[frame]);
    item.cfg.num_layers = 3'(frame_layers[frame]);
    item.cfg.num_symbols = SYMBOL_W'(frame_symbols[frame]);
    if (with_start) begin
      item.kind = EVENT_FRAME_START;
      event_queue.push_back(item);
      event_cycle.push_back(start);
    end
    for (int symbol = 1; symbol <= frame_symbols[frame] && with_symbols; symbol++) begin
      item.kind   = EVENT_SYMBOL_DONE;
      item.symbol = SYMBOL_W'(symbol);
      item.slot   = slot_t'((frame_slot[frame] + symbol - 1) % NUM_SLOTS);
      event_queue.push_back(item);
      event_cycle.push_back(start + 2 + 3 * symbol);
    end
  endtask

  task automatic start_run();
    event_queue.delete();
    event_cycle.delete();
    // The second run starts with a SYMBOL_DONE in its first cycle. The weight path starts after
    // every frame start, because a frame start clears the frame's weight record.
    for (int frame = 0; frame < frame_count; frame++) begin
      queue_frame(frame, (run == 2 && frame == 0) ? -5 : 20 * frame, !(run == 2 && frame == 0),
                  frame_late[frame] == 0);
    end
    sweep_seen = 0;
    pass_seen = 0;
    dones_seen = 0;
    done_expected = 0;
    passes_offered = 0;
    passes_done = 0;
    last_step_cycles.delete();
    group_current = -1;
    read_pass = 0;
    read_step = 0;
    flip_apply = -1;
    flip_pass = -1;
    flip_visible = -1;
    late_started = 0;
    guard_pass = -1;
    guard_slot = -1;
    guard_reads = 0;
    guard_lanes = 0;
    guard_done = 0;
    late_event_cycle = -1;
    late_first_read = -1;
    late_reads = 0;
    late_written = 0;
    late_timer = 0;
    late_chase_max = 0;
    pass_read_cycles.delete();
    progress_frame = 0;
    progress_hold  = 0;
    foreach (alternative[pass, step]) alternative[pass][step] = 0;
    foreach (error_power[index]) begin
      error_power[index]  = 0.0;
      signal_power[index] = 0.0;
      error_count[index]  = 0;
    end
    for (int frame = 0; frame < frame_count; frame++) begin
      if (frame_late[frame] == 0) done_expected += frame_symbols[frame];
    end
  endtask

  initial begin
    start_run();
    for (int frame = 0; frame < frame_count; frame++) begin
      if (frame_late[frame] != 0) late_frame = frame;
    end
  end

  // error of one checked lane against double precision, by pass (3 is the sweep)
  task automatic measure(det_lane_t got, real reference[4], int kind);
    if (reference[3] != 0.0) begin
      error_power[kind] += (real'(got.s_re) / 4096.0 - reference[0]) ** 2 +
          (real'(got.s_im) / 4096.0 - reference[1]) ** 2;
      signal_power[kind] += reference[2];
      error_count[kind]++;
    end
  endtask

  function automatic string lane_text(det_lane_t lane);
    return $sformatf(
        "rewritten %0d valid %0d cw %0d job %0d extra %0d bits %0d column %0d/%0d last %0d s %0d %0d bias %0d noise %0d",
        lane.rewritten,
        lane.valid,
        lane.cw,
        lane.job,
        lane.extra,
        lane.bits,
        lane.column,
        lane.columns,
        lane.last,
        lane.s_re,
        lane.s_im,
        lane.bias,
        lane.noise
    );
  endfunction

  task automatic check_beat();
    det_lane_t got;
    det_lane_t want;
    int choice;
    if (det_data[0].extra) begin
      if (pass_seen >= pass_beat_count) $fatal(1, "extra pass beat");
      choice = alternative[beat_pass[pass_seen]][beat_step[pass_seen]];
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        got  = det_data[lane];
        want = pass_lane[pass_seen][choice][lane];
        // a rewritten lane's arithmetic comes from no read and is not checked
        if (want.rewritten) begin
          want.s_re  = got.s_re;
          want.s_im  = got.s_im;
          want.bias  = got.bias;
          want.noise = got.noise;
          if (lane == 0 || want.valid) guard_lanes++;
        end
        if (got !== want) begin
          $display("run %0d pass %0d step %0d beat %0d lane %0d alternative %0d", run,
                   beat_pass[pass_seen], beat_step[pass_seen], pass_seen, lane, choice);
          $display("  got  %s", lane_text(got));
          $display("  want %s", lane_text(want));
          $fatal(1, "pass lane mismatch");
        end
        if (run == 2 && !want.rewritten)
          measure(got, pass_ref[pass_seen][choice][lane],
                  int'(pass_list[beat_pass[pass_seen]].pass));
      end
      pass_seen++;
    end else begin
      if (sweep_seen >= sweep_beat_count) $fatal(1, "extra sweep beat");
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        got  = det_data[lane];
        want = sweep_lane[2*sweep_seen+lane];
        if (got !== want) begin
          $display("run %0d sweep beat %0d lane %0d", run, sweep_seen, lane);
          $display("  got  %s", lane_text(got));
          $display("  want %s", lane_text(want));
          $fatal(1, "sweep lane mismatch");
        end
        if (run == 2) measure(got, sweep_ref[2*sweep_seen+lane], 3);
      end
      sweep_seen++;
    end
  endtask

  task automatic check_soft_read();
    while (read_pass < pass_count && pass_list[read_pass].pass == '0) read_pass++;
    if (read_pass >= passes_offered) $fatal(1, "soft-store read with no pass accepted");
    if (read_pass < passes_done) $fatal(1, "soft-store read of pass %0d after its done", read_pass);
    if (int'(soft_rd_slot) != step_slot[read_pass][read_step] ||
        int'(soft_rd_sc) != step_sc[read_pass][read_step]) begin
      $fatal(1, "pass %0d step %0d read slot %0d sc %0d, want slot %0d sc %0d", read_pass,
             read_step, soft_rd_slot, soft_rd_sc, step_slot[read_pass][read_step],
             step_sc[read_pass][read_step]);
    end
    if (read_step == 0) first_read[read_pass] = cycle;
    last_read[read_pass] = cycle;

    // the lookup one cycle before the read decides which table applies
    if (flip_pass == read_pass && flip_visible >= 0 && cycle - 1 >= flip_visible) begin
      alternative[read_pass][read_step] = 1;
    end
    if (flip_pass == read_pass && flip_visible == cycle) flips_between++;
    if (flip_after[read_pass] == read_step) begin
      flip_apply = cycle + 1;
      flip_pass  = read_pass;
    end
    // the pass runs to its end although its job stops and its release becomes due
    if (stop_step[read_pass] == read_step) begin
      jobs[pass_list[read_pass].job].stopped <= 1'b1;
      jobs[pass_list[read_pass].job].release_due <= 1'b1;
      stops_seen++;
    end
    if (late_step[read_pass] == read_step && late_started == 0 && run == 2) begin
      for (int frame = 0; frame < frame_count; frame++) begin
        if (frame_late[frame] != 0) queue_frame(frame, run_cycle - 4, 1'b0, 1'b1);
      end
      late_started = 1;
      late_pass = read_pass;
    end
    if (late_started == 1) pass_read_cycles.push_back(cycle);
    if (read_pass == guard_pass && sym_rd_valid) guard_reads++;
    // the ingress starts a new symbol in the pass's next slot while the pass walks
    if (rewrite_after[read_pass] == read_step) begin
      guard_pass  = read_pass;
      guard_slot  = rewrite_slot[read_pass];
      guard_reads = sym_rd_valid ? 1 : 0;
      slot_marks[guard_slot] <= '{
          writing: 1'b1,
          number: slot_marks[guard_slot].number + sequence_t'(NUM_SLOTS)
      };
    end
    read_step++;
    if (read_step == step_count[read_pass]) begin
      read_step = 0;
      read_pass++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: run %0d, sweep beats %0d/%0d, pass beats %0d/%0d, passes %0d/%0d", run,
             sweep_seen, sweep_beat_count, pass_seen, pass_beat_count, passes_done, pass_count);
    end

    // outputs stay quiet in reset
    if (!unit_rst_n && cycle > 1 && (det_valid || sym_rd_valid || weight_rd_valid || sweep_done_valid ||
                                pass_ready || soft_rd_valid || pass_done_valid)) begin
      $fatal(1, "output active during reset");
    end

    if (unit_rst_n) begin
      if (sym_rd_valid != weight_rd_valid) $fatal(1, "ring reads not paired");
      // a pass of the late frame reads its slots too, always together with a soft-store read
      if (sym_rd_valid && !soft_rd_valid && late_slot(int'(sym_rd_slot))) begin
        int offset;
        offset = (int'(weight_rd_entry) - frame_base[late_frame] + RING_ENTRIES) % RING_ENTRIES;
        if (offset != int'(sym_rd_sc) || offset >= late_written) begin
          $fatal(1, "late frame: weight entry %0d read for subcarrier %0d with %0d written",
                 weight_rd_entry, sym_rd_sc, late_written);
        end
        if (int'(sym_rd_slot) == frame_slot[late_frame] &&
            cycle - late_written_cycle[offset] > late_chase_max)
          late_chase_max = cycle - late_written_cycle[offset];
        if (late_first_read < 0) late_first_read = cycle;
        late_last_read = cycle;
        late_reads++;
      end
      // data-slot guard: no ring read of the slot under write, and only the steps before it read
      if (sym_rd_valid && guard_slot >= 0 && int'(sym_rd_slot) == guard_slot) begin
        $fatal(1, "ring read of slot %0d under write at cycle %0d", guard_slot, cycle);
      end
      if (soft_rd_valid) check_soft_read();
      if (det_valid && det_ready) check_beat();
      if (sweep_done_valid) dones_seen++;

      // pass handshake and done reports
      if (pass_valid && pass_ready) begin
        accepted_cycle[passes_offered] = cycle;
        passes_offered++;
      end
      // every pass, numbered 0 or not and rewritten or not, reports done in cycle c + 2 +
      // SOFT_RD_LATENCY of its last step c, which is the step of its last owner-map read
      if (u_dut.u_pass.o_step && u_dut.u_pass.final_step) last_step_cycles.push_back(cycle);
      if (pass_done_valid) begin
        if (passes_done >= passes_offered || pass_done !== pass_list[passes_done]) begin
          $fatal(1, "unexpected pass done %p", pass_done);
        end
        if (last_step_cycles.size() == 0 ||
            cycle != last_step_cycles.pop_front() + 2 + SOFT_RD_LATENCY) begin
          $fatal(1, "pass %0d done at cycle %0d, not %0d cycles after its last step", passes_done,
                 cycle, 2 + SOFT_RD_LATENCY);
        end
        if (pass_list[passes_done].pass == '0) zero_passes_timed++;
        if (passes_done == guard_pass) rewritten_passes_timed++;
        if (pass_list[passes_done].pass != '0 &&
            (read_pass <= passes_done || cycle < last_read[passes_done] + SOFT_RD_LATENCY)) begin
          $fatal(1, "pass %0d done before its reads returned", passes_done);
        end
        done_cycle[passes_done] = cycle;
        if (passes_done == guard_pass) begin
          if (guard_reads != rewrite_from[guard_pass]) begin
            $fatal(1, "guard pass issued %0d ring reads, want %0d", guard_reads,
                   rewrite_from[guard_pass]);
          end
          guard_done = 1;
        end
        passes_done++;
      end
    end

    // The frames' symbols are numbered in ring order from the first frame's slot, as the
    // ingress numbers them, until the guard case starts a new symbol in one slot.
    if (!unit_rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_marks[slot] <= '{
            writing: 1'b0,
            number: sequence_t'((slot - frame_slot[0] + NUM_SLOTS) % NUM_SLOTS + frame_slot[0])
        };
      end
    end

    // codeword states: the table of the group, then the flip
    if (flip_apply == cycle) begin
      cw_soft[flip_cw[flip_pass]] <= flip_value[flip_pass];
      flip_visible = cycle + 1;
    end
    if (rst_n && dones_seen >= done_expected && passes_done == passes_offered &&
        passes_offered < pass_count && pass_group[passes_offered] != group_current &&
        late_written >= group_wait[pass_group[passes_offered]] && !(pass_valid && !pass_ready)) begin
      if (group_wait[pass_group[passes_offered]] != 0)
        $display(
            "detector: group %0d offered at cycle %0d with %0d late weight entries written",
            pass_group[passes_offered],
            cycle,
            late_written
        );
      group_current = pass_group[passes_offered];
      for (int cw = 0; cw < NUM_CW; cw++) cw_soft[cw] <= group_table[group_current][cw];
    end

    // passes back to back within a group
    if (rst_n && passes_offered < pass_count && pass_group[passes_offered] == group_current) begin
      pass_valid <= 1'b1;
      pass_cmd   <= pass_list[passes_offered];
    end else begin
      pass_valid <= 1'b0;
    end

    // backpressure in the first run only, so that the second run measures the pace
    det_ready <= (run == 1) ? ($urandom % 10) < 7 : 1'b1;

    // weight path: every early frame complete, one after another, then the late frame one entry
    // every LATE_WEIGHT_INTERVAL cycles once its symbols are announced, so that its sweep waits
    if (rst_n && progress_frame < frame_count && frame_late[progress_frame] != 0) begin
      progress_frame++;
    end else if (rst_n && run_cycle > 20 * frame_count && progress_frame < frame_count) begin
      progress <= '{
          valid: 1'b1,
          frame_id: frame_id_t'(frame_id[progress_frame]),
          base: ring_addr_t'(frame_base[progress_frame]),
          written: sc_t'(frame_sc[progress_frame]),
          complete: 1'b1
      };
      progress_hold++;
      if (progress_hold == 3) begin
        progress_hold = 0;
        progress_frame++;
      end
    end

    if (rst_n && late_started != 0 && late_written < frame_sc[late_frame]) begin
      late_timer++;
      if (late_timer == LATE_WEIGHT_INTERVAL) begin
        late_timer = 0;
        late_written_cycle[late_written] = cycle + 1;
        late_written++;
        progress <= '{
            valid: 1'b1,
            frame_id: frame_id_t'(frame_id[late_frame]),
            base: ring_addr_t'(frame_base[late_frame]),
            written: sc_t'(late_written),
            complete: late_written == frame_sc[late_frame]
        };
      end
    end

    // reset once in the middle of the first group of passes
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
        start_run();
      end
    end else if (run == 1 && pass_seen == RESET_AFTER_PASS_BEATS && rst_n) begin
      $display("run 1: reset after %0d sweep and %0d pass beats checked", sweep_seen, pass_seen);
      rst_next = 1'b0;
      progress <= '0;
      reset_left = RESET_CYCLES;
    end
    rst_n <= rst_next;

    // events for the next cycle, the first one in the first cycle out of reset
    if (rst_next && rst_n) begin
      run_cycle++;
      if (event_queue.size() != 0 && event_cycle[0] <= run_cycle) begin
        frame_event_t item;
        int when;
        item = event_queue.pop_front();
        when = event_cycle.pop_front();
        event_in <= item;
        if (item.kind == EVENT_SYMBOL_DONE && late_slot(int'(item.slot)) && late_event_cycle < 0)
          late_event_cycle = cycle + 1;
      end else begin
        event_in <= '0;
      end
    end else begin
      event_in <= '0;
    end

    if (run == 2 && sweep_seen == sweep_beat_count && pass_seen == pass_beat_count &&
        passes_done == pass_count) begin
      if (guard_done == 0 || guard_lanes == 0) $fatal(1, "data-slot guard case not run");
      $display(
          "detector: data-slot guard: pass %0d read %0d of %0d steps before slot %0d was rewritten, %0d lanes rewritten, done reported",
          guard_pass, rewrite_from[guard_pass], step_count[guard_pass], guard_slot, guard_lanes);
      if (zero_passes_timed == 0 || rewritten_passes_timed == 0)
        $fatal(1, "done timing not checked on a pass 0 and a rewritten pass");
      $display(
          "detector: every done report %0d cycles after its pass's last step, %0d of them for pass 0 and %0d for the rewritten pass",
          2 + SOFT_RD_LATENCY, zero_passes_timed, rewritten_passes_timed);
      report();
      $display("TEST PASSED");
      $finish;
    end
  end

  // a pass whose reads overlap the late sweep is left out of the pace figures
  function automatic bit beside_sweep(int pass);
    return first_read[pass] <= late_last_read && last_read[pass] >= late_event_cycle;
  endfunction

  task automatic report();
    real error_db[4];
    string names[4];
    int gaps;
    int gap_total;
    int gap_min;
    int pace_steps;
    int pace_cycles;
    int pass_reads_in_late;
    int start_min;
    int start_max;
    int drain_min;
    int drain_max;
    names = '{"first pass (pass 0)", "second pass (pass 1)", "third pass (pass 2)", "sweep"};
    $display("detector: %0d sweep beats, %0d pass beats and %0d passes matched bit for bit",
             sweep_beat_count, pass_beat_count, pass_count);
    foreach (error_db[kind]) begin
      if (error_count[kind] == 0) $fatal(1, "no lanes measured for %s", names[kind]);
      error_db[kind] = 10.0 * $log10(error_power[kind] / signal_power[kind]);
      $display("detector: %s output error %.1f dB below symbol power over %0d elements",
               names[kind], -error_db[kind], error_count[kind]);
      if (error_db[kind] > ERROR_LIMIT_DB) $fatal(1, "error above the limit");
    end

    // pace and overhead of back-to-back passes that ran without the sweep
    pace_steps = 0;
    pace_cycles = 0;
    gaps = 0;
    gap_total = 0;
    gap_min = 1 << 30;
    for (int pass = 0; pass < pass_count; pass++) begin
      if (pass_list[pass].pass == '0 || beside_sweep(pass)) continue;
      pace_steps += step_count[pass] - 1;
      pace_cycles += last_read[pass] - first_read[pass];
      if (pass + 1 < pass_count && pass_group[pass+1] == pass_group[pass] &&
          pass_list[pass+1].pass != '0 && !beside_sweep(
              pass + 1
          )) begin
        gaps++;
        gap_total += first_read[pass+1] - last_read[pass];
        if (first_read[pass+1] - last_read[pass] < gap_min)
          gap_min = first_read[pass+1] - last_read[pass];
      end
    end
    $display(
        "detector: passes read %.2f cycles per subcarrier, %0d cycles from a pass's last read to the next pass's first (least), %.1f on average over %0d pairs",
        real'(pace_cycles) / real'(pace_steps), gap_min, real'(gap_total) / real'(gaps), gaps);
    start_min = 1 << 30;
    start_max = 0;
    drain_min = 1 << 30;
    drain_max = 0;
    for (int pass = 0; pass < pass_count; pass++) begin
      if (pass_list[pass].pass == '0) continue;
      if (!beside_sweep(pass)) begin
        start_min = (first_read[pass] - accepted_cycle[pass] < start_min) ?
            first_read[pass] - accepted_cycle[pass] : start_min;
        start_max = (first_read[pass] - accepted_cycle[pass] > start_max) ?
            first_read[pass] - accepted_cycle[pass] : start_max;
      end
      drain_min = (done_cycle[pass] - last_read[pass] < drain_min) ?
          done_cycle[pass] - last_read[pass] : drain_min;
      drain_max = (done_cycle[pass] - last_read[pass] > drain_max) ?
          done_cycle[pass] - last_read[pass] : drain_max;
    end
    $display(
        "detector: first soft-store read %0d to %0d cycles after the pass was accepted, pass done %0d to %0d cycles after the last",
        start_min, start_max, drain_min, drain_max);
    pass_reads_in_late = 0;
    foreach (pass_read_cycles[index]) begin
      if (pass_read_cycles[index] > late_first_read && pass_read_cycles[index] < late_last_read)
        pass_reads_in_late++;
    end
    $display(
        "detector: late symbols announced in mid-pass, first sweep read %0d cycles after the event, %0d sweep reads at %.2f cycles per read, %0d pass reads in between",
        late_first_read - late_event_cycle, late_reads,
        real'(late_last_read - late_first_read) / real'(late_reads - 1), pass_reads_in_late);
    $display(
        "detector: the late sweep chased its weights, each read at most %0d cycles after its entry was reported",
        late_chase_max);
    $display("detector: %0d reads found the flip between the lookup and the soft-store read",
             flips_between);
    if (pass_reads_in_late == 0) $fatal(1, "no pass step while the sweep waited for weights");
    if (stops_seen == 0) $fatal(1, "no job stopped in mid-pass");
    if (late_chase_max > YIELD_LIMIT) $fatal(1, "sweep read its weights too late");
    if (flips_between != 2) $fatal(1, "flip between lookup and read seen %0d times", flips_between);
  endtask

endmodule
