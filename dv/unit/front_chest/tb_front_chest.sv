module tb_front_chest;
  import bnc_pkg::*;
  import bnc_front_pkg::CHEST_LANES;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_FRAMES = 8;

  typedef struct {
    frame_cfg_t cfg;
    int base;
    bit lost;
    longint noise_var;
    bit hold;
    int num_jobs;
    longint noise_true;
    real interior_limit;
    real edge_limit;
    real noise_tolerance;
    real interval_tolerance;
    real layer_limit;
    int pilot_offset;
    int expected_offset;
    int noise_offset;
    int job_offset;
    int gap;
  } frame_t;

  typedef struct {
    int count;
    int first[NUM_RANGES];
    int last[NUM_RANGES];
  } job_ranges_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // device under test
  job_alloc_t [NUM_JOBS-1:0] jobs;
  logic pilot_valid;
  logic [ANT_W-1:0] pilot_antenna;
  sc_t pilot_sc;
  iq_t pilot_data;
  logic pilot_last;
  frame_cfg_t pilot_cfg;
  logic [CHEST_LANES-1:0] wr_valid;
  ring_addr_t [CHEST_LANES-1:0] wr_entry;
  logic [CHEST_LANES-1:0][ANT_W-1:0] wr_antenna;
  chan_t [CHEST_LANES-1:0][NUM_LAYERS-1:0] wr_data;
  chan_frame_t chan_frame;
  logic release_pulse;
  logic rd_valid;
  ring_addr_t rd_entry;
  chan_entry_t rd_data;
  logic noise_wr_valid;
  ring_addr_t noise_wr_entry;
  logic [NOISE_VAR_W-1:0] noise_wr_data;
  logic [NOISE_VAR_W-1:0] rd_noise_var;

  bnc_chest u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_jobs           (jobs),
      .i_pilot_valid    (pilot_valid),
      .i_pilot_antenna  (pilot_antenna),
      .i_pilot_sc       (pilot_sc),
      .i_pilot_data     (pilot_data),
      .i_pilot_last     (pilot_last),
      .i_pilot_cfg      (pilot_cfg),
      .o_chan_wr_valid  (wr_valid),
      .o_chan_wr_entry  (wr_entry),
      .o_chan_wr_antenna(wr_antenna),
      .o_chan_wr_data   (wr_data),
      .o_noise_wr_valid (noise_wr_valid),
      .o_noise_wr_entry (noise_wr_entry),
      .o_noise_wr_data  (noise_wr_data),
      .o_chan_frame     (chan_frame),
      .i_chan_release   (release_pulse)
  );

  bnc_channel_ring u_ring (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_wr_valid      (wr_valid),
      .i_wr_entry      (wr_entry),
      .i_wr_antenna    (wr_antenna),
      .i_wr_data       (wr_data),
      .i_noise_wr_valid(noise_wr_valid),
      .i_noise_wr_entry(noise_wr_entry),
      .i_noise_wr_data (noise_wr_data),
      .i_rd_valid      (rd_valid),
      .i_rd_entry      (rd_entry),
      .o_rd_data       (rd_data),
      .o_rd_noise_var  (rd_noise_var)
  );

  // expected values
  string outdir;
  frame_t frames[$];
  int pilot_re[$];
  int pilot_im[$];
  int expect_re[$];
  int expect_im[$];
  real truth_re[$];
  real truth_im[$];
  int expect_class[$];
  job_ranges_t job_ranges[$];
  longint expect_noise[$];
  int interval_frame[$];
  int interval_first[$];
  int interval_last[$];
  longint interval_noise[$];
  int noise_failures;
  int layer_failures;
  real noise_worst_db;
  real interval_worst_db;
  real interval_square_db;
  int interval_count;

  function automatic void load_phase(input int phase);
    int file;
    int f[21];
    frame_t frame;
    int re;
    int im;
    real tre;
    real tim;
    int pilot_offset;
    int expected_offset;
    int noise_offset;
    int job_offset;
    int cls;
    longint noise;
    int interval[3];
    int j[10];
    job_ranges_t job;
    frames.delete();
    expect_class.delete();
    job_ranges.delete();
    pilot_re.delete();
    pilot_im.delete();
    expect_re.delete();
    expect_im.delete();
    truth_re.delete();
    truth_im.delete();
    expect_noise.delete();
    interval_frame.delete();
    interval_first.delete();
    interval_last.delete();
    interval_noise.delete();
    file = $fopen($sformatf("%s/frames_p%0d.txt", outdir, phase), "r");
    if (file == 0) $fatal(1, "no frames file");
    pilot_offset = 0;
    expected_offset = 0;
    noise_offset = 0;
    job_offset = 0;
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        f[0],
        f[1],
        f[2],
        f[3],
        f[4],
        f[5],
        f[6],
        f[7],
        f[8],
        f[9],
        f[10],
        f[11],
        f[12],
        f[13],
        f[14],
        f[15],
        f[16],
        f[17],
        f[18],
        f[19],
        f[20]
    ) == 21) begin
      frame.cfg = '0;
      frame.cfg.frame_id = FRAME_ID_W'(f[0]);
      frame.cfg.fft_size = fft_size_e'(f[1]);
      frame.cfg.cp_len = 10'(f[2]);
      frame.cfg.num_symbols = SYMBOL_W'(f[3]);
      frame.cfg.num_sc = SC_W'(f[4]);
      frame.cfg.num_layers = 3'(f[5]);
      frame.cfg.zc_length = SC_W'(f[6]);
      frame.cfg.zc_root = SC_W'(f[7]);
      frame.cfg.tap_window = 10'(f[8]);
      frame.base = f[9];
      frame.lost = f[10] != 0;
      frame.noise_var = longint'(unsigned'(f[11]));
      frame.hold = f[12] != 0;
      frame.num_jobs = f[13];
      frame.noise_true = longint'(f[14]);
      frame.interior_limit = real'(f[15]) / 10.0;
      frame.edge_limit = real'(f[16]) / 10.0;
      frame.noise_tolerance = real'(f[17]) / 10.0;
      frame.gap = f[18];
      frame.interval_tolerance = real'(f[19]) / 10.0;
      frame.layer_limit = real'(f[20]) / 10.0;
      frame.pilot_offset = pilot_offset;
      frame.expected_offset = expected_offset;
      frame.noise_offset = noise_offset;
      frame.job_offset = job_offset;
      noise_offset += f[4];
      job_offset += f[13];
      pilot_offset += NUM_ANT * f[4];
      expected_offset += NUM_ANT * NUM_LAYERS * f[4];
      frames.push_back(frame);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/pilots_p%0d.txt", outdir, phase), "r");
    while ($fscanf(
        file, "%d %d\n", re, im
    ) == 2) begin
      pilot_re.push_back(re);
      pilot_im.push_back(im);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/expected_p%0d.txt", outdir, phase), "r");
    while ($fscanf(
        file, "%d %d %f %f %d\n", re, im, tre, tim, cls
    ) == 5) begin
      expect_class.push_back(cls);
      expect_re.push_back(re);
      expect_im.push_back(im);
      truth_re.push_back(tre);
      truth_im.push_back(tim);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/noise_p%0d.txt", outdir, phase), "r");
    if (file == 0) $fatal(1, "no noise file");
    while ($fscanf(
        file, "%d\n", noise
    ) == 1) begin
      expect_noise.push_back(noise);
    end
    $fclose(file);
    if (expect_noise.size() != noise_offset)
      $fatal(1, "noise file holds %0d values, expected %0d", expect_noise.size(), noise_offset);
    file = $fopen($sformatf("%s/intervals_p%0d.txt", outdir, phase), "r");
    if (file == 0) $fatal(1, "no intervals file");
    while ($fscanf(
        file, "%d %d %d %d\n", interval[0], interval[1], interval[2], noise
    ) == 4) begin
      interval_frame.push_back(interval[0]);
      interval_first.push_back(interval[1]);
      interval_last.push_back(interval[2]);
      interval_noise.push_back(noise);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/jobs_p%0d.txt", outdir, phase), "r");
    if (file == 0) $fatal(1, "no jobs file");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d\n",
        j[0],
        j[1],
        j[2],
        j[3],
        j[4],
        j[5],
        j[6],
        j[7],
        j[8],
        j[9]
    ) == 10) begin
      job.count = j[1];
      for (int r = 0; r < NUM_RANGES; r++) begin
        job.first[r] = j[2+2*r];
        job.last[r]  = j[3+2*r];
      end
      job_ranges.push_back(job);
    end
    $fclose(file);
  endfunction

  // the jobs of frame i take half (i mod 2) of the job table, so the previous frame keeps its own
  task automatic set_jobs(input frame_t frame, input int index);
    for (int slot = 0; slot < NUM_JOBS / 2; slot++) begin
      int entry;
      entry = (index % 2) * (NUM_JOBS / 2) + slot;
      jobs[entry] <= '0;
      if (slot < frame.num_jobs) begin
        job_alloc_t job;
        job = '0;
        job.valid = 1'b1;
        job.frame_id = frame.cfg.frame_id;
        job.last_range = 2'(job_ranges[frame.job_offset+slot].count - 1);
        for (int r = 0; r < NUM_RANGES; r++) begin
          job.ranges[r].first = SC_W'(job_ranges[frame.job_offset+slot].first[r]);
          job.ranges[r].last  = SC_W'(job_ranges[frame.job_offset+slot].last[r]);
        end
        jobs[entry] <= job;
      end
    end
    @(posedge clk);
  endtask

  int last_pilot_cycle;
  int first_antenna_cycle;

  // pilot driver
  task automatic drive_frame(input frame_t frame, input int extra_gap,
                             input int stop_after_antennas);
    int points;
    int k_count;
    points  = 512 << int'(frame.cfg.fft_size);
    k_count = int'(frame.cfg.num_sc);
    for (int a = 0; a < NUM_ANT; a++) begin
      if (a == stop_after_antennas) return;
      for (int k = 0; k < k_count; k++) begin
        pilot_valid <= 1'b1;
        pilot_antenna <= ANT_W'(a);
        pilot_sc <= SC_W'(k);
        pilot_data.re <= SAMPLE_W'(pilot_re[frame.pilot_offset+a*k_count+k]);
        pilot_data.im <= SAMPLE_W'(pilot_im[frame.pilot_offset+a*k_count+k]);
        pilot_last <= k == k_count - 1;
        pilot_cfg <= frame.cfg;
        if (a == NUM_ANT - 1 && k == k_count - 1) last_pilot_cycle = cycle + 1;
        if (a == 0 && k == k_count - 1) first_antenna_cycle = cycle + 1;
        @(posedge clk);
      end
      pilot_valid <= 1'b0;
      pilot_last  <= 1'b0;
      repeat (points - k_count + ((a % 2 == 0) ? 0 : extra_gap)) @(posedge clk);
    end
  endtask

  // ring writes into a shadow copy, per frame
  int shadow_re[RING_ENTRIES][NUM_ANT][NUM_LAYERS];
  int shadow_im[RING_ENTRIES][NUM_ANT][NUM_LAYERS];
  int shadow_count[RING_ENTRIES][NUM_ANT];
  longint shadow_noise[RING_ENTRIES];
  int shadow_noise_count[RING_ENTRIES];
  int writes;
  int last_write_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes = 0;
    end else begin
      for (int lane = 0; lane < CHEST_LANES; lane++) begin
        if (wr_valid[lane]) begin
          for (int layer = 0; layer < NUM_LAYERS; layer++) begin
            shadow_re[wr_entry[lane]][wr_antenna[lane]][layer] = wr_data[lane][layer].re;
            shadow_im[wr_entry[lane]][wr_antenna[lane]][layer] = wr_data[lane][layer].im;
          end
          shadow_count[wr_entry[lane]][wr_antenna[lane]]++;
          writes++;
          last_write_cycle = cycle;
        end
      end
      if (noise_wr_valid) begin
        shadow_noise[noise_wr_entry] = longint'(noise_wr_data);
        shadow_noise_count[noise_wr_entry]++;
        last_write_cycle = cycle;
      end
    end
  end

  // frame reports: values, region, noise, accuracy
  bit release_ready[$];
  bit release_held[$];
  bit unhold;
  int reported;
  int checked_values;
  int allocated[$];
  bit held[$];
  int read_queue[$];
  int latency_worst;
  real error_worst_db;

  task automatic check_frame(input frame_t frame);
    int  k_count;
    int  entry;
    int  index;
    int  errors;
    real error_sum;
    real power_sum;
    real edge_error;
    real edge_power;
    real noise_db;
    real dr;
    real di;
    bit  interior;
    bit  near_edge;
    int  noise_errors;
    int  intervals;
    real interval_db;
    real frame_worst_db;
    k_count = int'(frame.cfg.num_sc);
    if (chan_frame.cfg.frame_id != frame.cfg.frame_id || chan_frame.lost != frame.lost) begin
      $fatal(1, "frame report %0d lost %0d, expected frame %0d lost %0d", chan_frame.cfg.frame_id,
             chan_frame.lost, frame.cfg.frame_id, frame.lost);
    end
    // a lost frame writes nothing, which the final count of unclaimed writes shows
    if (frame.lost) return;
    if (int'(chan_frame.base) != frame.base)
      $fatal(
          1, "frame %0d base %0d, expected %0d", frame.cfg.frame_id, chan_frame.base, frame.base
      );
    if (longint'(chan_frame.noise_var) != frame.noise_var) begin
      $fatal(1, "frame %0d noise_var %0d, expected %0d", frame.cfg.frame_id, chan_frame.noise_var,
             frame.noise_var);
    end
    errors = 0;
    error_sum = 0;
    power_sum = 0;
    edge_error = 0;
    edge_power = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int k = 0; k < k_count; k++) begin
        entry = (frame.base + k) % RING_ENTRIES;
        if (shadow_count[entry][a] != 1)
          $fatal(
              1,
              "frame %0d entry %0d antenna %0d written %0d times",
              frame.cfg.frame_id,
              entry,
              a,
              shadow_count[entry][a]
          );
        shadow_count[entry][a] = 0;
        interior = expect_class[frame.expected_offset+a*NUM_LAYERS*k_count+k] == 1;
        near_edge = expect_class[frame.expected_offset+a*NUM_LAYERS*k_count+k] == 2;
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          index = frame.expected_offset + (a * NUM_LAYERS + layer) * k_count + k;
          kept_re[reported][(a*NUM_LAYERS+layer)*k_count+k] = shadow_re[entry][a][layer];
          kept_im[reported][(a*NUM_LAYERS+layer)*k_count+k] = shadow_im[entry][a][layer];
          if (shadow_re[entry][a][layer] != expect_re[index] || shadow_im[entry][a][layer] != expect_im[index]) begin
            errors++;
            if (errors < 5)
              $display(
                  "frame %0d antenna %0d layer %0d k %0d: got (%0d, %0d) expected (%0d, %0d)",
                  frame.cfg.frame_id,
                  a,
                  layer,
                  k,
                  shadow_re[entry][a][layer],
                  shadow_im[entry][a][layer],
                  expect_re[index],
                  expect_im[index]
              );
          end
          checked_values++;
          if (layer < int'(frame.cfg.num_layers)) begin
            dr = real'(shadow_re[entry][a][layer]) - truth_re[index];
            di = real'(shadow_im[entry][a][layer]) - truth_im[index];
            if (interior) begin
              error_sum += dr * dr + di * di;
              power_sum += truth_re[index] * truth_re[index] + truth_im[index] * truth_im[index];
            end
            if (near_edge) begin
              edge_error += dr * dr + di * di;
              edge_power += truth_re[index] * truth_re[index] + truth_im[index] * truth_im[index];
            end
          end
        end
      end
    end
    if (errors != 0)
      $fatal(1, "frame %0d: %0d estimates differ from the model", frame.cfg.frame_id, errors);

    // noise bank: every entry written once, with its interval's value or zero
    noise_errors = 0;
    for (int k = 0; k < k_count; k++) begin
      entry = (frame.base + k) % RING_ENTRIES;
      if (shadow_noise_count[entry] != 1)
        $fatal(
            1,
            "frame %0d noise entry %0d written %0d times",
            frame.cfg.frame_id,
            entry,
            shadow_noise_count[entry]
        );
      shadow_noise_count[entry] = 0;
      kept_noise[reported][k]   = shadow_noise[entry];
      if (shadow_noise[entry] != expect_noise[frame.noise_offset+k]) begin
        noise_errors++;
        if (noise_errors < 5)
          $display(
              "frame %0d k %0d: noise %0d expected %0d",
              frame.cfg.frame_id,
              k,
              shadow_noise[entry],
              expect_noise[frame.noise_offset+k]
          );
      end
    end
    if (noise_errors != 0)
      $fatal(
          1, "frame %0d: %0d noise entries differ from the model", frame.cfg.frame_id, noise_errors
      );

    // each interval's noise against the variance that made the stimulus, and each layer's error
    intervals = 0;
    frame_worst_db = 0.0;
    foreach (interval_frame[i]) begin
      if (interval_frame[i] == reported && frame.layer_limit != 0) begin
        real layer_db;
        real worst_layer_db;
        worst_layer_db = -1000.0;
        for (int layer = 0; layer < int'(frame.cfg.num_layers); layer++) begin
          real layer_error;
          real layer_power;
          layer_error = 0;
          layer_power = 0;
          for (int a = 0; a < NUM_ANT; a++) begin
            for (int k = interval_first[i]; k <= interval_last[i]; k++) begin
              index = frame.expected_offset + (a * NUM_LAYERS + layer) * k_count + k;
              entry = (frame.base + k) % RING_ENTRIES;
              dr = real'(shadow_re[entry][a][layer]) - truth_re[index];
              di = real'(shadow_im[entry][a][layer]) - truth_im[index];
              layer_error += dr * dr + di * di;
              layer_power += truth_re[index] * truth_re[index] + truth_im[index] * truth_im[index];
            end
          end
          layer_db = 10.0 * $log10(layer_error / layer_power);
          if (layer_db > worst_layer_db) worst_layer_db = layer_db;
        end
        $display("frame %0d interval %0d to %0d (%0d): worst layer error %.1f dB",
                 frame.cfg.frame_id, interval_first[i], interval_last[i],
                 interval_last[i] - interval_first[i] + 1, worst_layer_db);
        if (worst_layer_db > frame.layer_limit) begin
          $display("frame %0d interval %0d to %0d: a layer's error is above %.1f dB",
                   frame.cfg.frame_id, interval_first[i], interval_last[i], frame.layer_limit);
          layer_failures++;
        end
      end
      if (interval_frame[i] == reported && frame.noise_true != 0) begin
        intervals++;
        if (interval_noise[i] == 0) begin
          $display("frame %0d interval %0d to %0d: noise 0", frame.cfg.frame_id, interval_first[i],
                   interval_last[i]);
          if (frame.interval_tolerance > 0) noise_failures++;
          continue;
        end
        interval_db = 10.0 * $log10(real'(interval_noise[i]) / real'(frame.noise_true));
        interval_square_db += interval_db * interval_db;
        interval_count++;
        if ((interval_db < 0 ? -interval_db : interval_db) > (frame_worst_db < 0 ? -frame_worst_db : frame_worst_db))
          frame_worst_db = interval_db;
        if (frame.interval_tolerance > 0 && (interval_db > frame.interval_tolerance ||
                                             interval_db < -frame.interval_tolerance)) begin
          $display("frame %0d interval %0d to %0d: noise %0d, %.2f dB off", frame.cfg.frame_id,
                   interval_first[i], interval_last[i], interval_noise[i], interval_db);
          noise_failures++;
        end
      end
    end
    if (intervals > 0 && frame.noise_true != 0) begin
      $display("frame %0d: %0d intervals, worst interval noise %.2f dB from the stimulus",
               frame.cfg.frame_id, intervals, frame_worst_db);
      if ((frame_worst_db < 0 ? -frame_worst_db : frame_worst_db) > interval_worst_db)
        interval_worst_db = frame_worst_db < 0 ? -frame_worst_db : frame_worst_db;
    end
    if (power_sum > 0) begin
      $display("frame %0d: error against the true channel %.1f dB away from the interval ends",
               frame.cfg.frame_id, 10.0 * $log10(error_sum / power_sum));
      if (10.0 * $log10(error_sum / power_sum) > frame.interior_limit) begin
        $fatal(1, "frame %0d estimate error above %.1f dB", frame.cfg.frame_id,
               frame.interior_limit);
      end
      if (10.0 * $log10(error_sum / power_sum) > error_worst_db)
        error_worst_db = 10.0 * $log10(error_sum / power_sum);
    end
    if (edge_power > 0) begin
      $display("frame %0d: error within 16 subcarriers of the interval ends %.1f dB",
               frame.cfg.frame_id, 10.0 * $log10(edge_error / edge_power));
      if (10.0 * $log10(edge_error / edge_power) > frame.edge_limit) begin
        $fatal(1, "frame %0d edge error above %.1f dB", frame.cfg.frame_id, frame.edge_limit);
      end
    end
    // noise_var against the variance that made the stimulus; no noise taps give 0
    if (chan_frame.noise_var != 0 && frame.noise_true != 0) begin
      noise_db = 10.0 * $log10(real'(chan_frame.noise_var) / real'(frame.noise_true));
      $display("frame %0d: noise_var %0d against %0d from the stimulus, %.2f dB",
               frame.cfg.frame_id, chan_frame.noise_var, frame.noise_true, noise_db);
      if ((noise_db < 0 ? -noise_db : noise_db) > noise_worst_db)
        noise_worst_db = noise_db < 0 ? -noise_db : noise_db;
      if (frame.noise_tolerance > 0 && (noise_db > frame.noise_tolerance ||
                                        noise_db < -frame.noise_tolerance)) begin
        $display("frame %0d: noise_var off by more than %.1f dB", frame.cfg.frame_id,
                 frame.noise_tolerance);
        noise_failures++;
      end
    end
  endtask

  // values of the checked frames, [frame][antenna][layer][k] flattened, and noise [frame][k], for the pair checks
  int kept_re[int][int];
  int kept_im[int][int];
  longint kept_noise[int][int];

  // frames that must agree exactly in estimates and noise (kind 0), differ somewhere in the estimates
  // (kind 1), or have every noise value raised by at least 10 dB (kind 2), on subcarriers first to last
  task automatic check_pairs(input int phase);
    int file;
    int kind;
    int frame_a;
    int frame_b;
    int first;
    int last;
    int differ;
    int k_count;
    int index;
    int pairs;
    int noise_differ;
    int noise_low;
    file = $fopen($sformatf("%s/pairs_p%0d.txt", outdir, phase), "r");
    if (file == 0) return;
    pairs = 0;
    while ($fscanf(
        file, "%d %d %d %d %d\n", kind, frame_a, frame_b, first, last
    ) == 5) begin
      k_count = int'(frames[frame_a].cfg.num_sc);
      differ = 0;
      noise_differ = 0;
      noise_low = 0;
      for (int k = first; k <= last; k++) begin
        if (kept_noise[frame_a][k] != kept_noise[frame_b][k]) noise_differ++;
        if (real'(kept_noise[frame_b][k]) < 10.0 * real'(kept_noise[frame_a][k])) noise_low++;
      end
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          for (int k = first; k <= last; k++) begin
            index = (a * NUM_LAYERS + layer) * k_count + k;
            if (kept_re[frame_a][index] != kept_re[frame_b][index] ||
                kept_im[frame_a][index] != kept_im[frame_b][index])
              differ++;
          end
        end
      end
      if (kind == 0 && noise_differ != 0)
        $fatal(
            1,
            "frames %0d and %0d: %0d noise values on k %0d to %0d changed",
            frame_a,
            frame_b,
            noise_differ,
            first,
            last
        );
      if (kind == 2 && noise_low != 0)
        $fatal(
            1,
            "frames %0d and %0d: %0d noise values on k %0d to %0d raised by less than 10 dB",
            frame_a,
            frame_b,
            noise_low,
            first,
            last
        );
      if (kind == 0 && differ != 0)
        $fatal(
            1,
            "frames %0d and %0d: %0d estimates on k %0d to %0d changed",
            frame_a,
            frame_b,
            differ,
            first,
            last
        );
      if (kind == 1 && differ == 0)
        $fatal(
            1,
            "frames %0d and %0d: no estimate on k %0d to %0d changed",
            frame_a,
            frame_b,
            first,
            last
        );
      $display("frames %0d and %0d, k %0d to %0d: %0d estimates and %0d noise values differ",
               frame_a, frame_b, first, last, differ, noise_differ);
      if (kind == 2) begin
        real rise_db;
        real low_db;
        real high_db;
        low_db  = 1000.0;
        high_db = -1000.0;
        for (int k = first; k <= last; k++) begin
          rise_db = 10.0 * $log10(real'(kept_noise[frame_b][k]) / real'(kept_noise[frame_a][k]));
          if (rise_db < low_db) low_db = rise_db;
          if (rise_db > high_db) high_db = rise_db;
        end
        $display("frames %0d and %0d: noise on k %0d to %0d raised by %.1f to %.1f dB", frame_a,
                 frame_b, first, last, low_db, high_db);
      end
      pairs++;
    end
    $fclose(file);
    $display("%0d frame pairs compared", pairs);
  endtask

  // every write belongs to exactly one checked frame
  task automatic check_unclaimed();
    int unclaimed;
    unclaimed = 0;
    for (int entry = 0; entry < RING_ENTRIES; entry++) begin
      unclaimed += shadow_noise_count[entry];
      shadow_noise_count[entry] = 0;
      for (int a = 0; a < NUM_ANT; a++) begin
        unclaimed += shadow_count[entry][a];
        shadow_count[entry][a] = 0;
      end
    end
    if (unclaimed != 0)
      $fatal(1, "%0d ring writes outside the regions of the reported frames", unclaimed);
  endtask

  // ring read-back of each checked frame through the read port
  int read_frame_offset[$];
  int read_pending_k[$];
  int read_pending_frame[$];
  frame_t read_frames[$];
  int read_k;
  int reads_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      read_k = 0;
      read_frames.delete();
      read_pending_k.delete();
    end else begin
      rd_valid <= 1'b0;
      if (read_frames.size() > 0) begin
        rd_valid <= 1'b1;
        rd_entry <= RING_W'((read_frames[0].base + read_k) % RING_ENTRIES);
        read_pending_k.push_back(read_k);
        read_k++;
        if (read_k == int'(read_frames[0].cfg.num_sc)) begin
          read_k = 0;
          void'(read_frames.pop_front());
        end
      end
    end
  end

  frame_t read_check_frames[$];
  int read_check_k;

  always @(posedge clk) begin
    int k;
    int index;
    if (rst_n && read_pending_k.size() > 0 && $past(rd_valid, 2)) begin
      k = read_pending_k.pop_front();
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          index = read_check_frames[0].expected_offset + (a * NUM_LAYERS + layer) * int'(read_check_frames[0].cfg.num_sc) + k;
          if (rd_data[a][layer].re != expect_re[index] || rd_data[a][layer].im != expect_im[index]) begin
            $fatal(
                1,
                "ring read frame %0d antenna %0d layer %0d k %0d: got (%0d, %0d) expected (%0d, %0d)",
                read_check_frames[0].cfg.frame_id, a, layer, k, rd_data[a][layer].re,
                rd_data[a][layer].im, expect_re[index], expect_im[index]);
          end
        end
      end
      if (longint'(rd_noise_var) != expect_noise[read_check_frames[0].noise_offset+k]) begin
        $fatal(1, "ring read frame %0d k %0d: noise %0d expected %0d",
               read_check_frames[0].cfg.frame_id, k, rd_noise_var,
               expect_noise[read_check_frames[0].noise_offset+k]);
      end
      reads_checked++;
      if (k == int'(read_check_frames[0].cfg.num_sc) - 1) begin
        void'(read_check_frames.pop_front());
        // the region is read, release it unless it is held
        release_ready.push_back(1);
      end
    end
  end

  // releases in allocation order, held frames only once a lost frame has been reported

  always @(posedge clk) begin
    if (!rst_n) begin
      release_pulse <= 1'b0;
      release_ready.delete();
      release_held.delete();
      unhold = 0;
    end else begin
      release_pulse <= 1'b0;
      if (release_ready.size() > 0 && release_held.size() > 0 && (!release_held[0] || unhold)) begin
        release_pulse <= 1'b1;
        void'(release_ready.pop_front());
        void'(release_held.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    frame_t frame;
    if (rst_n && chan_frame.valid) begin
      if (reported >= frames.size()) $fatal(1, "unexpected frame report");
      frame = frames[reported];
      check_frame(frame);
      if (!frame.lost) begin
        release_held.push_back(frame.hold);
        read_frames.push_back(frame);
        read_check_frames.push_back(frame);
        if (last_pilot_cycle > 0 && cycle - last_pilot_cycle > latency_worst)
          latency_worst = cycle - last_pilot_cycle;
        $display(
            "[%0d] frame %0d: last pilot sample to last ring write %0d cycles (%.2f T)", cycle,
            frame.cfg.frame_id, last_write_cycle - last_pilot_cycle,
            real'(last_write_cycle - last_pilot_cycle) / (4.0 * real'((512 << int'(frame.cfg.fft_size)) + int'(frame.cfg.cp_len))));
      end else begin
        unhold = 1;
        $display("[%0d] frame %0d lost, no ring room", cycle, frame.cfg.frame_id);
      end
      writes = 0;
      reported++;
    end
  end

  initial begin
    int file;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir not given");
    jobs = '0;
    pilot_valid = 1'b0;
    pilot_last = 1'b0;
    error_worst_db = -1000.0;
    noise_worst_db = 0.0;
    noise_failures = 0;
    interval_worst_db = 0.0;
    interval_square_db = 0.0;
    interval_count = 0;
    load_phase(0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (frames[i]) begin
      set_jobs(frames[i], i);
      drive_frame(frames[i], 17 * i, NUM_ANT);
      repeat (frames[i].gap) @(posedge clk);
    end
    wait (reported == frames.size());
    wait (read_check_frames.size() == 0);
    $display("phase 0: %0d frames reported", reported);
    check_unclaimed();
    check_pairs(0);
    kept_re.delete();
    kept_im.delete();
    kept_noise.delete();

    // reset while a pilot is coming in
    set_jobs(frames[frames.size()-1], frames.size() - 1);
    drive_frame(frames[frames.size()-1], 0, 2);
    rst_n <= 1'b0;
    pilot_valid <= 1'b0;
    repeat (4) @(posedge clk);

    // the cut frame's region was taken and may hold zero writes, which the reset leaves behind
    foreach (shadow_count[entry, a]) shadow_count[entry][a] = 0;
    foreach (shadow_noise_count[entry]) shadow_noise_count[entry] = 0;

    // phase 1, the first pilot sample in the first cycle after reset
    load_phase(1);
    reported = 0;
    last_pilot_cycle = 0;
    rst_n <= 1'b1;
    foreach (frames[i]) begin
      set_jobs(frames[i], i);
      drive_frame(frames[i], 5, NUM_ANT);
      repeat (frames[i].gap) @(posedge clk);
    end
    wait (reported == frames.size());
    wait (read_check_frames.size() == 0);
    repeat (20) @(posedge clk);
    check_unclaimed();
    check_pairs(1);
    $display("%0d estimates checked against the model, %0d ring entries read back", checked_values,
             reads_checked);
    $display("worst interior error against the true channel %.1f dB", error_worst_db);
    $display("worst pooled noise_var deviation from the stimulus %.2f dB", noise_worst_db);
    if (interval_count > 0)
      $display(
          "interval noise against the stimulus: %0d intervals, worst %.2f dB, rms %.2f dB",
          interval_count,
          interval_worst_db,
          $sqrt(
              interval_square_db / interval_count
          )
      );
    if (noise_failures != 0)
      $fatal(1, "%0d frames or intervals with noise outside the tolerance", noise_failures);
    if (layer_failures != 0)
      $fatal(1, "%0d intervals with a layer's error above its limit", layer_failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
