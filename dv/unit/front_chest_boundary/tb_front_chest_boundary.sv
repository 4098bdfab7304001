module tb_front_chest_boundary;
  import bnc_pkg::*;
  import bnc_front_pkg::CHEST_LANES;

  localparam int WATCHDOG_CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
  end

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
  logic noise_wr_valid;
  ring_addr_t noise_wr_entry;
  logic [NOISE_VAR_W-1:0] noise_wr_data;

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
      .i_chan_release   (1'b0)
  );

  string outdir;
  frame_cfg_t cfg;
  longint noise_var;
  real limit_db;
  int pilot_re[$];
  int pilot_im[$];
  int expect_re[$];
  int expect_im[$];
  real truth_re[$];
  real truth_im[$];
  int user_first[$];
  int user_last[$];
  int shadow_re[SC_MAX][NUM_ANT][NUM_LAYERS];
  int shadow_im[SC_MAX][NUM_ANT][NUM_LAYERS];
  longint expect_noise[$];
  longint shadow_noise[SC_MAX];
  int shadow_noise_count[SC_MAX];

  always @(posedge clk) begin
    for (int lane = 0; lane < CHEST_LANES; lane++) begin
      if (rst_n && wr_valid[lane]) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          shadow_re[wr_entry[lane]][wr_antenna[lane]][layer] = wr_data[lane][layer].re;
          shadow_im[wr_entry[lane]][wr_antenna[lane]][layer] = wr_data[lane][layer].im;
        end
      end
    end
    if (rst_n && noise_wr_valid) begin
      shadow_noise[noise_wr_entry] = longint'(noise_wr_data);
      shadow_noise_count[noise_wr_entry]++;
    end
  end

  initial begin
    int file;
    int f[10];
    int re;
    int im;
    real tre;
    real tim;
    int k_count;
    int index;
    int mismatches;
    longint noise;
    int failing;
    int worst_k;
    real worst_db;
    real error_db;
    real dr;
    real di;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir not given");
    file = $fopen($sformatf("%s/frame.txt", outdir), "r");
    if ($fscanf(
            file,
            "%d %d %d %d %d %d %d %d %d %d %f\n",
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
            limit_db
        ) != 11)
      $fatal(1, "bad frame file");
    $fclose(file);
    cfg = '0;
    cfg.frame_id = FRAME_ID_W'(f[0]);
    cfg.fft_size = fft_size_e'(f[1]);
    cfg.cp_len = 10'(f[2]);
    cfg.num_symbols = SYMBOL_W'(f[3]);
    cfg.num_sc = SC_W'(f[4]);
    cfg.num_layers = 3'(f[5]);
    cfg.zc_length = SC_W'(f[6]);
    cfg.zc_root = SC_W'(f[7]);
    cfg.tap_window = 10'(f[8]);
    noise_var = longint'(unsigned'(f[9]));
    k_count = f[4];
    file = $fopen($sformatf("%s/pilots.txt", outdir), "r");
    while ($fscanf(
        file, "%d %d\n", re, im
    ) == 2) begin
      pilot_re.push_back(re);
      pilot_im.push_back(im);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/expected.txt", outdir), "r");
    while ($fscanf(
        file, "%d %d %f %f\n", re, im, tre, tim
    ) == 4) begin
      expect_re.push_back(re);
      expect_im.push_back(im);
      truth_re.push_back(tre);
      truth_im.push_back(tim);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/noise.txt", outdir), "r");
    if (file == 0) $fatal(1, "no noise file");
    while ($fscanf(
        file, "%d\n", noise
    ) == 1) begin
      expect_noise.push_back(noise);
    end
    $fclose(file);
    if (expect_noise.size() != k_count)
      $fatal(1, "noise file holds %0d values", expect_noise.size());
    file = $fopen($sformatf("%s/users.txt", outdir), "r");
    while ($fscanf(
        file, "%d %d\n", f[0], f[1]
    ) == 2) begin
      user_first.push_back(f[0]);
      user_last.push_back(f[1]);
    end
    $fclose(file);

    // the jobs of the frame, one range each on layer 0
    jobs = '0;
    foreach (user_first[user]) begin
      jobs[user].valid = 1'b1;
      jobs[user].frame_id = cfg.frame_id;
      jobs[user].user = USER_W'(user);
      jobs[user].layer_mask = 4'b0001;
      jobs[user].ranges[0].first = SC_W'(user_first[user]);
      jobs[user].ranges[0].last = SC_W'(user_last[user]);
    end

    pilot_valid = 1'b0;
    pilot_last  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int k = 0; k < k_count; k++) begin
        pilot_valid <= 1'b1;
        pilot_antenna <= ANT_W'(a);
        pilot_sc <= SC_W'(k);
        pilot_data.re <= SAMPLE_W'(pilot_re[a*k_count+k]);
        pilot_data.im <= SAMPLE_W'(pilot_im[a*k_count+k]);
        pilot_last <= k == k_count - 1;
        pilot_cfg <= cfg;
        @(posedge clk);
      end
      pilot_valid <= 1'b0;
      pilot_last  <= 1'b0;
      repeat (2048 - k_count) @(posedge clk);
    end
    wait (chan_frame.valid);

    // the RTL agrees with a model of the same algorithm
    mismatches = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        for (int k = 0; k < k_count; k++) begin
          index = (a * NUM_LAYERS + layer) * k_count + k;
          if (shadow_re[k][a][layer] != expect_re[index] || shadow_im[k][a][layer] != expect_im[index])
            mismatches++;
        end
      end
    end
    if (mismatches != 0) $fatal(1, "%0d estimates differ from the model", mismatches);
    if (longint'(chan_frame.noise_var) != noise_var)
      $fatal(1, "noise_var %0d, expected %0d", chan_frame.noise_var, noise_var);
    for (int k = 0; k < k_count; k++) begin
      if (shadow_noise_count[k] != 1 || shadow_noise[k] != expect_noise[k])
        $fatal(
            1,
            "k %0d: noise %0d written %0d times, expected %0d once",
            k,
            shadow_noise[k],
            shadow_noise_count[k],
            expect_noise[k]
        );
    end
    foreach (user_first[user]) begin
      $display("user %0d: interval noise %0d, frame noise_var %0d", user,
               shadow_noise[user_first[user]], chan_frame.noise_var);
    end
    $display("estimates, interval noise and noise_var agree with the model of the same algorithm");

    // every estimate against its own user's true channel, layer 0
    failing = 0;
    foreach (user_first[user]) begin
      worst_db = -1000.0;
      worst_k  = -1;
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int k = user_first[user]; k <= user_last[user]; k++) begin
          index = (a * NUM_LAYERS) * k_count + k;
          dr = real'(shadow_re[k][a][0]) - truth_re[index];
          di = real'(shadow_im[k][a][0]) - truth_im[index];
          error_db = 10.0 * $log10((dr * dr + di * di + 1.0e-9) /
                                   (truth_re[index] * truth_re[index] + truth_im[index] * truth_im[index])
              );
          if (error_db > limit_db) failing++;
          if (error_db > worst_db) begin
            worst_db = error_db;
            worst_k  = k;
          end
        end
      end
      $display("user %0d (k %0d to %0d): worst estimate error %.1f dB at k %0d", user,
               user_first[user], user_last[user], worst_db, worst_k);
    end
    if (failing != 0) begin
      $fatal(1, "%0d estimates are further than %.1f dB from their user's true channel", failing,
             limit_db);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
