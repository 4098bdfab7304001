module tb_weights_chain;
  import bnc_pkg::*;
  import bnc_weights_pkg::*;

  localparam int MAX_FRAMES = 16;
  localparam int FIELDS = 217;
  localparam int SYMBOLS = 4;
  localparam int F_KIND = 0;
  localparam int F_M = 2;
  localparam int F_SIGMA = 3;
  localparam int F_COND = 4;
  localparam int F_DIAG = 5;
  localparam int F_OFF = 9;
  localparam int F_HN = 21;
  localparam int F_W = 53;
  localparam int F_G = 85;
  localparam int F_NGAIN = 117;
  localparam int F_SYMBOL = 121;
  localparam int KIND_ZERO_CHANNEL = 4;
  localparam int KIND_FULL_SCALE = 5;
  localparam int FLOOR = 16;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam real LSB = 1.0 / real'(1 << MANT_FRAC);
  localparam real W_SCALE = real'(1 << 24);
  localparam real NGAIN_SCALE = real'(1 << 30);
  localparam real Y_SCALE = real'(1 << 8);
  // bounds stated in the channel inversion section
  localparam real RECON_BOUND_LSB = 64.0;
  localparam real W_REL_BOUND = 2.0e-3;
  localparam real G_BOUND = 1.0e-2;
  localparam real NGAIN_BOUND = 1.0e-3;
  localparam real G_CONSISTENCY = 1.0e-4;
  localparam real G_LIMIT = 2.0;
  localparam real OUTPUT_ERROR_DB = -38.0;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // design under test
  chan_frame_t chan_frame;
  logic chan_rd_valid;
  ring_addr_t chan_rd_entry;
  chan_entry_t chan_rd_data;
  logic [NOISE_VAR_W-1:0] chan_rd_noise_var;
  logic chan_release;
  logic [15:0] noise_floor;
  logic qr_in_valid;
  logic qr_in_ready;
  qr_in_t qr_in_data;
  logic h_valid;
  logic h_ready;
  h_pass_t h_data;
  logic qr_out_valid;
  logic qr_out_ready;
  qr_out_t qr_out_data;
  logic wr_valid;
  logic wr_ready;
  weight_tag_t wr_tag;
  weight_entry_t wr_data;
  logic rd_valid;
  ring_addr_t rd_entry;
  weight_entry_t rd_data;
  weight_progress_t progress;
  logic release_pulse;

  // link gates for backpressure, one allow signal per link
  logic [3:0] allow;
  logic gram_qr_valid;
  logic gram_qr_ready;
  logic gram_h_valid;
  logic gram_h_ready;
  logic qr_bs_valid;
  logic qr_bs_ready;
  logic bs_ring_valid;
  logic bs_ring_ready;

  assign gram_qr_valid = qr_in_valid & allow[0];
  assign qr_in_ready = gram_qr_ready & allow[0];
  assign gram_h_valid = h_valid & allow[1];
  assign h_ready = gram_h_ready & allow[1];
  assign qr_bs_valid = qr_out_valid & allow[2];
  assign qr_out_ready = qr_bs_ready & allow[2];
  assign bs_ring_valid = wr_valid & allow[3];
  assign wr_ready = bs_ring_ready & allow[3];

  bnc_gram u_gram (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_chan_frame       (chan_frame),
      .o_chan_rd_valid    (chan_rd_valid),
      .o_chan_rd_entry    (chan_rd_entry),
      .i_chan_rd_data     (chan_rd_data),
      .i_chan_rd_noise_var(chan_rd_noise_var),
      .o_chan_release     (chan_release),
      .i_noise_floor      (noise_floor),
      .o_qr_valid         (qr_in_valid),
      .i_qr_ready         (qr_in_ready),
      .o_qr_data          (qr_in_data),
      .o_h_valid          (h_valid),
      .i_h_ready          (h_ready),
      .o_h_data           (h_data)
  );

  bnc_qr u_qr (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(gram_qr_valid),
      .o_ready(gram_qr_ready),
      .i_data (qr_in_data),
      .o_valid(qr_out_valid),
      .i_ready(qr_out_ready),
      .o_data (qr_out_data)
  );

  bnc_backsub u_backsub (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_qr_valid(qr_bs_valid),
      .o_qr_ready(qr_bs_ready),
      .i_qr_data (qr_out_data),
      .i_h_valid (gram_h_valid),
      .o_h_ready (gram_h_ready),
      .i_h_data  (h_data),
      .o_wr_valid(wr_valid),
      .i_wr_ready(wr_ready),
      .o_wr_tag  (wr_tag),
      .o_wr_data (wr_data)
  );

  bnc_weight_ring u_ring (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(bs_ring_valid),
      .o_wr_ready(bs_ring_ready),
      .i_wr_tag  (wr_tag),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_entry(rd_entry),
      .o_rd_data (rd_data),
      .o_progress(progress),
      .i_release (release_pulse)
  );

  // Gram and QR handshakes are low in every cycle of the units' reset, which
  // follows rst_n by one cycle
  logic unit_rst_n;

  always @(posedge clk) begin
    unit_rst_n <= rst_n;
    if (unit_rst_n === 1'b0 && {qr_in_valid, h_valid, gram_qr_ready, qr_out_valid} !== '0) begin
      $fatal(1, "handshake not low in reset: Gram %b %b, QR %b %b", qr_in_valid, h_valid,
             gram_qr_ready, qr_out_valid);
    end
  end

  // frames and expectations
  int num_frames;
  int frame_id[MAX_FRAMES];
  int frame_base[MAX_FRAMES];
  int frame_size[MAX_FRAMES];
  int frame_layers[MAX_FRAMES];
  longint frame_noise[MAX_FRAMES];
  int frame_floor[MAX_FRAMES];
  int frame_first[MAX_FRAMES];
  chan_entry_t channel[];
  longint channel_noise[];
  longint rec[];
  int total_sc;

  function automatic longint field(int sc_index, int index);
    return rec[sc_index*FIELDS+index];
  endfunction

  task automatic load(string outdir);
    int fd;
    int code;
    int value_re;
    int value_im;
    fd = $fopen({outdir, "/chain_frames.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the frame file");
    code = $fscanf(fd, "%d", num_frames);
    total_sc = 0;
    for (int j = 0; j < num_frames; j++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          frame_id[j],
          frame_base[j],
          frame_size[j],
          frame_layers[j],
          frame_noise[j],
          frame_floor[j]
      );
      frame_first[j] = total_sc;
      total_sc += frame_size[j];
      channel = new[total_sc] (channel);
      channel_noise = new[total_sc] (channel_noise);
      for (int k = 0; k < frame_size[j]; k++) begin
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          for (int layer = 0; layer < NUM_LAYERS; layer++) begin
            code = $fscanf(fd, "%d %d", value_re, value_im);
            channel[frame_first[j]+k][ant][layer].re = CHAN_W'(value_re);
            channel[frame_first[j]+k][ant][layer].im = CHAN_W'(value_im);
          end
        end
        code = $fscanf(fd, "%d", channel_noise[frame_first[j]+k]);
        if (code != 1) $fatal(1, "short frame file");
      end
    end
    $fclose(fd);
    rec = new[total_sc * FIELDS];
    fd  = $fopen({outdir, "/chain_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the expectation file");
    for (int index = 0; index < total_sc * FIELDS; index++) begin
      code = $fscanf(fd, "%d", rec[index]);
      if (code != 1) $fatal(1, "short expectation file");
    end
    $fclose(fd);
  endtask

  // channel ring model with a read latency of two cycles, noise variance per entry
  chan_entry_t ring[RING_ENTRIES];
  longint ring_noise[RING_ENTRIES];
  chan_entry_t read_pipe[CHAN_RD_LATENCY];
  longint read_noise_pipe[CHAN_RD_LATENCY];
  int read_entry_pipe[CHAN_RD_LATENCY];
  bit read_valid_pipe[CHAN_RD_LATENCY];

  always @(posedge clk) begin
    read_valid_pipe[0] <= chan_rd_valid;
    read_entry_pipe[0] <= int'(chan_rd_entry);
    read_pipe[0] <= ring[chan_rd_entry];
    read_noise_pipe[0] <= ring_noise[chan_rd_entry];
    for (int stage = 1; stage < CHAN_RD_LATENCY; stage++) begin
      read_valid_pipe[stage] <= read_valid_pipe[stage-1];
      read_entry_pipe[stage] <= read_entry_pipe[stage-1];
      read_pipe[stage] <= read_pipe[stage-1];
      read_noise_pipe[stage] <= read_noise_pipe[stage-1];
    end
  end

  assign chan_rd_data = read_pipe[CHAN_RD_LATENCY-1];
  assign chan_rd_noise_var = NOISE_VAR_W'(read_noise_pipe[CHAN_RD_LATENCY-1]);

  // frames announced to gram and not yet released by it
  int gram_queue[$];
  int announced;
  longint cycle;
  longint announce_cycle[MAX_FRAMES];
  longint first_read_cycle[MAX_FRAMES];

  function automatic bit in_region(int j, int entry);
    int offset;
    offset = (entry - frame_base[j] + RING_ENTRIES) % RING_ENTRIES;
    return offset < frame_size[j];
  endfunction

  function automatic bit overlaps(int j, int other);
    for (int k = 0; k < frame_size[j]; k++) begin
      if (in_region(other, (frame_base[j] + k) % RING_ENTRIES)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && chan_rd_valid) begin
      bit found;
      found = 1'b0;
      foreach (gram_queue[q]) begin
        if (in_region(gram_queue[q], int'(chan_rd_entry))) begin
          found = 1'b1;
          if (first_read_cycle[gram_queue[q]] == 0) first_read_cycle[gram_queue[q]] = cycle;
        end
      end
      if (!found) $fatal(1, "gram read entry %0d outside every unreleased frame", chan_rd_entry);
    end
    if (rst_n && chan_release) begin
      if (gram_queue.size() == 0) $fatal(1, "channel release with no frame outstanding");
      void'(gram_queue.pop_front());
    end
  end

  // with now set the caller is at a falling edge and the frame is offered in the next cycle
  task automatic announce(int j, bit lost, bit now = 1'b0);
    if (!lost) begin
      foreach (gram_queue[q]) begin
        if (overlaps(j, gram_queue[q])) $fatal(1, "testbench announced overlapping frames");
      end
      for (int k = 0; k < frame_size[j]; k++) begin
        ring[(frame_base[j]+k)%RING_ENTRIES] = channel[frame_first[j]+k];
        ring_noise[(frame_base[j]+k)%RING_ENTRIES] = channel_noise[frame_first[j]+k];
      end
      gram_queue.push_back(j);
      announce_cycle[j] = cycle;
    end
    if (!now) @(negedge clk);
    chan_frame.valid = 1'b1;
    chan_frame.lost = lost;
    chan_frame.cfg.frame_id = frame_id_t'(frame_id[j]);
    chan_frame.cfg.num_sc = sc_t'(frame_size[j]);
    chan_frame.cfg.num_layers = 3'(frame_layers[j]);
    chan_frame.base = ring_addr_t'(frame_base[j]);
    chan_frame.noise_var = NOISE_VAR_W'(frame_noise[j]);
    @(negedge clk);
    chan_frame.valid = 1'b0;
  endtask

  task automatic announce_when_free(int j);
    bit busy;
    do begin
      busy = 1'b0;
      foreach (gram_queue[q]) begin
        if (overlaps(j, gram_queue[q])) busy = 1'b1;
      end
      if (busy) @(posedge clk);
    end while (busy);
    announce(j, 1'b0);
  endtask

  // subcarriers whose floored sigma^2 differs from the previous subcarrier's
  int sigma_changes;

  // expected order of subcarriers through every link
  int order[$];
  int qr_in_index;
  int h_index;
  int qr_out_index;
  int write_index;

  function automatic int global_of(int position);
    return order[position];
  endfunction

  task automatic expect_frame(int j);
    for (int k = 0; k < frame_size[j]; k++) begin
      order.push_back(frame_first[j] + k);
    end
  endtask

  function automatic int frame_of(int sc_index);
    for (int j = 0; j < num_frames; j++) begin
      if (sc_index >= frame_first[j] && sc_index < frame_first[j] + frame_size[j]) return j;
    end
    return -1;
  endfunction

  // gram outputs, bit-exact
  always @(posedge clk) begin
    if (rst_n && gram_qr_valid && gram_qr_ready) begin
      int g;
      int j;
      if (qr_in_index >= order.size()) $fatal(1, "unexpected qr input");
      g = global_of(qr_in_index);
      j = frame_of(g);
      if (qr_in_data.tag.frame_id != frame_id_t'(frame_id[j]) || int'(qr_in_data.tag.sc) != g - frame_first[j]
          || qr_in_data.tag.first != (g == frame_first[j])
          || qr_in_data.tag.last != (g == frame_first[j] + frame_size[j] - 1)) begin
        $fatal(1, "qr input %0d: tag mismatch (frame %0d sc %0d first %0d last %0d)", g,
               qr_in_data.tag.frame_id, qr_in_data.tag.sc, qr_in_data.tag.first,
               qr_in_data.tag.last);
      end
      if (int'(qr_in_data.exponent) != int'(field(g, F_M))) begin
        $fatal(1, "qr input %0d: exponent %0d, expected %0d", g, qr_in_data.exponent, field(g, F_M
               ));
      end
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (longint'(qr_in_data.diag[l]) != field(g, F_DIAG + l)) begin
          $fatal(1, "qr input %0d: diagonal %0d is %0d, expected %0d", g, l, qr_in_data.diag[l],
                 field(g, F_DIAG + l));
        end
      end
      for (int k = 0; k < OFFDIAG; k++) begin
        if (longint'(qr_in_data.offdiag[k].re) != field(
                g, F_OFF + 2 * k
            ) || longint'(qr_in_data.offdiag[k].im) != field(
                g, F_OFF + 2 * k + 1
            )) begin
          $fatal(1, "qr input %0d: off-diagonal %0d mismatch", g, k);
        end
      end
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (longint'(qr_in_data.hh[l][ant].re) != field(
                  g, F_HN + 8 * ant + 2 * l
              ) || longint'(qr_in_data.hh[l][ant].im) != -field(
                  g, F_HN + 8 * ant + 2 * l + 1
              )) begin
            $fatal(1, "qr input %0d: h^h (%0d,%0d) mismatch", g, l, ant);
          end
        end
      end
      qr_in_index++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && gram_h_valid && gram_h_ready) begin
      int g;
      if (h_index >= order.size()) $fatal(1, "unexpected h pass");
      g = global_of(h_index);
      if (int'(h_data.tag.sc) != g - frame_first[frame_of(
              g
          )] || longint'(h_data.noise_var) != field(
              g, F_SIGMA
          ) || int'(h_data.exponent) != int'(field(
              g, F_M
          ))) begin
        $fatal(1, "h pass %0d: tag, variance or exponent mismatch (variance %0d, expected %0d)", g,
               h_data.noise_var, field(g, F_SIGMA));
      end
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (longint'(h_data.h[ant][l].re) != field(
                  g, F_HN + 8 * ant + 2 * l
              ) || longint'(h_data.h[ant][l].im) != field(
                  g, F_HN + 8 * ant + 2 * l + 1
              )) begin
            $fatal(1, "h pass %0d: h (%0d,%0d) mismatch", g, ant, l);
          end
        end
      end
      if (g != frame_first[frame_of(g)] && field(g, F_SIGMA) != field(g - 1, F_SIGMA))
        sigma_changes++;
      h_index++;
    end
  end

  // qr outputs, r^h r against a^h a
  real worst_recon;

  task automatic check_r(int g, qr_out_t result);
    real r_re[4][4];
    real r_im[4][4];
    real a_re[4][4];
    real a_im[4][4];
    if (result.pivot_error) $fatal(1, "qr output %0d: pivot error flagged", g);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        r_re[i][j] = 0.0;
        r_im[i][j] = 0.0;
      end
      r_re[i][i] = real'(result.r_diag[i]) * LSB;
      a_re[i][i] = real'(field(g, F_DIAG + i)) * LSB;
      a_im[i][i] = 0.0;
    end
    for (int k = 0; k < OFFDIAG; k++) begin
      int i;
      int j;
      i = k < 3 ? 0 : (k < 5 ? 1 : 2);
      j = k < 3 ? k + 1 : (k < 5 ? k - 1 : 3);
      r_re[i][j] = real'(result.r_offdiag[k].re) * LSB;
      r_im[i][j] = real'(result.r_offdiag[k].im) * LSB;
      a_re[i][j] = real'(field(g, F_OFF + 2 * k)) * LSB;
      a_im[i][j] = real'(field(g, F_OFF + 2 * k + 1)) * LSB;
      a_re[j][i] = a_re[i][j];
      a_im[j][i] = -a_im[i][j];
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        real sum_re;
        real sum_im;
        real gram_re;
        real gram_im;
        real error;
        sum_re  = 0.0;
        sum_im  = 0.0;
        gram_re = 0.0;
        gram_im = 0.0;
        for (int k = 0; k < 4; k++) begin
          sum_re += r_re[k][i] * r_re[k][j] + r_im[k][i] * r_im[k][j];
          sum_im += r_re[k][i] * r_im[k][j] - r_im[k][i] * r_re[k][j];
          gram_re += a_re[k][i] * a_re[k][j] + a_im[k][i] * a_im[k][j];
          gram_im += a_re[k][i] * a_im[k][j] - a_im[k][i] * a_re[k][j];
        end
        error = $sqrt((sum_re - gram_re) ** 2 + (sum_im - gram_im) ** 2) / LSB;
        if (error > worst_recon) worst_recon = error;
        if (error > RECON_BOUND_LSB) begin
          $fatal(1, "qr output %0d: R^H R differs from A^H A by %0.1f LSB", g, error);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && qr_bs_valid && qr_bs_ready) begin
      int g;
      if (qr_out_index >= order.size()) $fatal(1, "unexpected qr output");
      g = global_of(qr_out_index);
      if (int'(qr_out_data.tag.sc) != g - frame_first[frame_of(g)])
        $fatal(1, "qr output out of order");
      check_r(g, qr_out_data);
      backsub_cycle[g] = cycle;
      qr_out_index++;
    end
  end

  // weight ring writes and progress
  longint write_cycle[];
  longint backsub_cycle[];
  longint last_progress_cycle;
  int progress_frame;

  always @(posedge clk) begin
    if (rst_n && bs_ring_valid && bs_ring_ready) begin
      int g;
      if (write_index >= order.size()) $fatal(1, "unexpected weight write");
      g = global_of(write_index);
      if (int'(wr_tag.sc) != g - frame_first[frame_of(g)]) $fatal(1, "weight write out of order");
      write_cycle[g] = cycle;
      write_index++;
    end
  end

  // weight checks through the read port
  real err_sum;
  real sym_sum;
  real worst_w;
  real worst_g;
  real worst_ngain;
  real corner_err[8];
  real corner_sym[8];
  int checked_entries;
  int target_entries;
  int saturated_gains;

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    if (exponent >= 0) begin
      for (int k = 0; k < exponent; k++) value *= 2.0;
    end else begin
      for (int k = 0; k < -exponent; k++) value /= 2.0;
    end
    return value;
  endfunction

  task automatic check_entry(int g, weight_entry_t entry);
    int  j;
    int  kind;
    int  layers;
    bit  target;
    real scale;
    real err;
    real ref_sum;
    real largest;
    j = frame_of(g);
    kind = int'(field(g, F_KIND));
    layers = frame_layers[j];
    target = kind != KIND_FULL_SCALE && kind != KIND_ZERO_CHANNEL && field(g, F_COND) <= 1000;
    scale = pow2(int'(entry.exponent) + int'(field(g, F_M)));

    // w against numpy, in the normalized scale
    err = 0.0;
    ref_sum = 0.0;
    largest = 0.0;
    for (int n = 0; n < NUM_LAYERS; n++) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        real hw_re;
        real hw_im;
        hw_re = real'(entry.w[n][ant].re) * scale;
        hw_im = real'(entry.w[n][ant].im) * scale;
        err += (hw_re - real'(field(
            g, F_W + 8 * n + 2 * ant
        )) / W_SCALE) ** 2 + (hw_im - real'(field(
            g, F_W + 8 * n + 2 * ant + 1
        )) / W_SCALE) ** 2;
        ref_sum += (real'(field(
            g, F_W + 8 * n + 2 * ant
        )) / W_SCALE) ** 2 + (real'(field(
            g, F_W + 8 * n + 2 * ant + 1
        )) / W_SCALE) ** 2;
        if (n >= layers && (entry.w[n][ant] != '0))
          $fatal(1, "entry %0d: unused layer %0d has weights", g, n);
        if (abs_real(real'(entry.w[n][ant].re)) > largest)
          largest = abs_real(real'(entry.w[n][ant].re));
        if (abs_real(real'(entry.w[n][ant].im)) > largest)
          largest = abs_real(real'(entry.w[n][ant].im));
      end
    end
    if (largest != 0.0 && (largest < 65536.0 || largest > 131071.0)) begin
      $fatal(1, "entry %0d: largest weight %0.0f outside [2^16, 2^17)", g, largest);
    end
    if (target && ref_sum > 0.0) begin
      if ($sqrt(err / ref_sum) > worst_w) worst_w = $sqrt(err / ref_sum);
      if ($sqrt(err / ref_sum) > W_REL_BOUND) begin
        $fatal(1, "entry %0d: relative weight error %g (condition %0d)", g, $sqrt(err / ref_sum),
               field(g, F_COND));
      end
    end

    // g and noise gains
    for (int n = 0; n < NUM_LAYERS; n++) begin
      real gain_err;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        gain_err = abs_real(
            real'(entry.g[n][l].re) / real'(1 << GAIN_FRAC) - real'(field(
                g, F_G + 8 * n + 2 * l)) / W_SCALE
        ) + abs_real(
            real'(entry.g[n][l].im) / real'(1 << GAIN_FRAC) - real'(field(
                g, F_G + 8 * n + 2 * l + 1)) / W_SCALE
        );
        if ((n >= layers || l >= layers) && entry.g[n][l] != '0) begin
          $fatal(1, "entry %0d: unused layer gain (%0d,%0d) is not zero", g, n, l);
        end
        if (target) begin
          if (gain_err > worst_g) worst_g = gain_err;
          if (gain_err > G_BOUND)
            $fatal(1, "entry %0d: gain (%0d,%0d) error %g", g, n, l, gain_err);
        end
      end
      gain_err = abs_real(
          real'(entry.noise_gain[n]) / real'(1 << NGAIN_FRAC) - real'(field(
              g, F_NGAIN + n)) / NGAIN_SCALE
      );
      if (n >= layers && entry.noise_gain[n] != '0)
        $fatal(1, "entry %0d: unused layer noise gain", g);
      if (target) begin
        if (gain_err > worst_ngain) worst_ngain = gain_err;
        if (gain_err > NGAIN_BOUND) $fatal(1, "entry %0d: noise gain %0d error %g", g, n, gain_err);
      end
      if (frame_floor[j] > 0 && n < layers && entry.g[n][n].re < 0)
        $fatal(1, "entry %0d: negative bias", g);
    end

    // g against the stored w times h, saturated rather than wrapped
    for (int n = 0; n < layers; n++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        real sum_re;
        real sum_im;
        real hw_re;
        real hw_im;
        real tolerance;
        sum_re = 0.0;
        sum_im = 0.0;
        tolerance = G_CONSISTENCY;
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          real w_re;
          real w_im;
          real h_re;
          real h_im;
          w_re = real'(entry.w[n][ant].re) * scale;
          w_im = real'(entry.w[n][ant].im) * scale;
          h_re = real'(field(g, F_HN + 8 * ant + 2 * l)) * LSB;
          h_im = real'(field(g, F_HN + 8 * ant + 2 * l + 1)) * LSB;
          sum_re += w_re * h_re - w_im * h_im;
          sum_im += w_re * h_im + w_im * h_re;
          tolerance += largest * scale * (abs_real(h_re) + abs_real(h_im)) / 16384.0;
        end
        hw_re = real'(entry.g[n][l].re) / real'(1 << GAIN_FRAC);
        hw_im = real'(entry.g[n][l].im) / real'(1 << GAIN_FRAC);
        if (sum_re > G_LIMIT * 1.001) sum_re = G_LIMIT;
        if (sum_re < -G_LIMIT * 1.001) sum_re = -G_LIMIT;
        if (sum_im > G_LIMIT * 1.001) sum_im = G_LIMIT;
        if (sum_im < -G_LIMIT * 1.001) sum_im = -G_LIMIT;
        if (abs_real(hw_re - sum_re) > tolerance || abs_real(hw_im - sum_im) > tolerance) begin
          $fatal(1, "entry %0d: gain (%0d,%0d) is (%f, %f), stored W H gives (%f, %f)", g, n, l,
                 hw_re, hw_im, sum_re, sum_im);
        end
        if (abs_real(sum_re) >= G_LIMIT || abs_real(sum_im) >= G_LIMIT) saturated_gains++;
      end
    end

    // detector output s = w y
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      int base;
      base = F_SYMBOL + 24 * symbol;
      for (int n = 0; n < layers; n++) begin
        real s_re;
        real s_im;
        real e;
        s_re = 0.0;
        s_im = 0.0;
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          real w_re;
          real w_im;
          real y_re;
          real y_im;
          w_re = real'(entry.w[n][ant].re) * pow2(int'(entry.exponent));
          w_im = real'(entry.w[n][ant].im) * pow2(int'(entry.exponent));
          y_re = real'(field(g, base + 2 * ant)) / Y_SCALE;
          y_im = real'(field(g, base + 2 * ant + 1)) / Y_SCALE;
          s_re += w_re * y_re - w_im * y_im;
          s_im += w_re * y_im + w_im * y_re;
        end
        e = (s_re - real'(field(g, base + 8 + 2 * n)) / W_SCALE) ** 2 +
            (s_im - real'(field(g, base + 8 + 2 * n + 1)) / W_SCALE) ** 2;
        if (target) begin
          err_sum += e;
          sym_sum += (real'(field(
              g, base + 16 + 2 * n
          )) / W_SCALE) ** 2 + (real'(field(
              g, base + 16 + 2 * n + 1
          )) / W_SCALE) ** 2;
        end else begin
          corner_err[kind] += e;
          corner_sym[kind] += (real'(field(
              g, base + 16 + 2 * n
          )) / W_SCALE) ** 2 + (real'(field(
              g, base + 16 + 2 * n + 1
          )) / W_SCALE) ** 2;
        end
      end
    end
    if (target) target_entries++;
    checked_entries++;
  endtask

  // reader: chases progress, plus random rereads of checked entries of resident frames
  typedef struct {
    int sc_index;
    int entry;
  } read_t;

  read_t read_queue[$];
  read_t read_issue;
  int chase_frame;
  int chase_next;
  int resident[$];
  int verified[MAX_FRAMES];
  int random_read_percent;
  int ring_base[MAX_FRAMES];

  always @(negedge clk) begin
    rd_valid <= 1'b0;
    if (rst_n && progress.valid && chase_frame >= 0 && progress.frame_id == frame_id_t'(frame_id[chase_frame])
        && chase_next < int'(progress.written)) begin
      rd_valid <= 1'b1;
      rd_entry <= ring_addr_t'((int'(progress.base) + chase_next) % RING_ENTRIES);
      read_issue.sc_index = frame_first[chase_frame] + chase_next;
      read_issue.entry = (int'(progress.base) + chase_next) % RING_ENTRIES;
      ring_base[chase_frame] = int'(progress.base);
      chase_next++;
    end else if (rst_n && resident.size() > 0 && $urandom_range(99) < random_read_percent) begin
      int j;
      int k;
      j = resident[$urandom_range(resident.size()-1)];
      k = $urandom_range(verified[j] > 0 ? verified[j] - 1 : 0);
      if (verified[j] > 0) begin
        rd_valid <= 1'b1;
        rd_entry <= ring_addr_t'((ring_base[j] + k) % RING_ENTRIES);
        read_issue.sc_index = frame_first[j] + k;
        read_issue.entry = (ring_base[j] + k) % RING_ENTRIES;
      end
    end
  end

  read_t read_pipe_tb[WEIGHT_RD_LATENCY];
  bit read_valid_tb[WEIGHT_RD_LATENCY];

  always @(posedge clk) begin
    read_valid_tb[0] <= rd_valid && rst_n;
    read_pipe_tb[0]  <= read_issue;
    for (int stage = 1; stage < WEIGHT_RD_LATENCY; stage++) begin
      read_valid_tb[stage] <= read_valid_tb[stage-1] && rst_n;
      read_pipe_tb[stage]  <= read_pipe_tb[stage-1];
    end
    if (rst_n && read_valid_tb[WEIGHT_RD_LATENCY-1]) begin
      int g;
      int j;
      g = read_pipe_tb[WEIGHT_RD_LATENCY-1].sc_index;
      j = frame_of(g);
      if (g - frame_first[j] >= verified[j]) begin
        check_entry(g, rd_data);
        reference_entry[g] = rd_data;
        verified[j] = g - frame_first[j] + 1;
      end else if (rd_data != reference_entry[g]) begin
        $fatal(1, "entry %0d of frame %0d changed while resident", g, frame_id[j]);
      end
    end
  end

  weight_entry_t reference_entry[];

  // progress semantics
  weight_progress_t progress_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      progress_last <= '0;
    end else begin
      if (progress != progress_last) begin
        last_progress_cycle = cycle;
        if (progress.frame_id == progress_last.frame_id && progress_last.valid) begin
          if (progress.written != progress_last.written + 1'b1 || progress.base != progress_last.base) begin
            $fatal(1, "progress jumped from %0d to %0d", progress_last.written, progress.written);
          end
        end else if (progress.written != 1) begin
          $fatal(1, "new frame progress starts at %0d", progress.written);
        end
      end
      progress_last <= progress;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle - last_progress_cycle > 60000) $fatal(1, "watchdog: no progress for 60000 cycles");
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: cycle limit");
  end

  task automatic release_ring();
    @(negedge clk);
    release_pulse = 1'b1;
    @(negedge clk);
    release_pulse = 1'b0;
  endtask

  task automatic wait_verified(int j);
    while (verified[j] < frame_size[j]) @(posedge clk);
  endtask

  task automatic run_frame_set(int first, int last);
    for (int j = first; j <= last; j++) begin
      expect_frame(j);
      announce_when_free(j);
    end
  endtask

  // main sequence
  int release_next;
  longint rate_first;
  longint rate_last;

  task automatic chase_frames(int first, int last, bit release_each);
    for (int j = first; j <= last; j++) begin
      chase_frame = j;
      chase_next  = 0;
      wait_verified(j);
      resident.push_back(j);
      if (release_each) begin
        while (resident.size() > 2) begin
          void'(resident.pop_front());
          release_ring();
        end
      end
    end
  endtask

  initial begin
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    load(outdir);
    write_cycle = new[total_sc];
    backsub_cycle = new[total_sc];
    reference_entry = new[total_sc];
    foreach (verified[j]) verified[j] = 0;
    foreach (first_read_cycle[j]) first_read_cycle[j] = 0;
    foreach (corner_err[k]) begin
      corner_err[k] = 0.0;
      corner_sym[k] = 0.0;
    end
    err_sum = 0.0;
    sym_sum = 0.0;
    worst_recon = 0.0;
    worst_w = 0.0;
    worst_g = 0.0;
    worst_ngain = 0.0;
    cycle = 0;
    last_progress_cycle = 0;
    chase_frame = -1;
    random_read_percent = 0;
    allow = '1;
    chan_frame = '0;
    release_pulse = 1'b0;
    noise_floor = 16'(FLOOR);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // a lost frame first, then the full-size frame and the layer and corner frames back to back
    announce(5, 1'b1);
    fork
      run_frame_set(0, 5);
      chase_frames(0, 5, 1'b1);
    join
    rate_first = write_cycle[frame_first[0]];
    rate_last  = write_cycle[frame_first[0]+frame_size[0]-1];
    $display("rate: %0.3f cycles per subcarrier over frame %0d (%0d subcarriers)",
             real'(rate_last - rate_first) / real'(frame_size[0] - 1), frame_id[0], frame_size[0]);
    $display("latency: %0d cycles from the first channel read to the first weight write",
             write_cycle[frame_first[0]] - first_read_cycle[0]);
    $display("back substitution latency: %0d cycles from input handshake to weight write handshake",
             write_cycle[frame_first[0]] - backsub_cycle[frame_first[0]]);
    if (real'(rate_last - rate_first) / real'(frame_size[0] - 1) > 8.0)
      $fatal(1, "rate target missed");
    while (resident.size() > 0) begin
      void'(resident.pop_front());
      release_ring();
    end

    // ring full: the third large frame waits for the first to be released
    random_read_percent = 40;
    fork
      run_frame_set(6, 8);
      begin
        chase_frames(6, 7, 1'b0);
        chase_frame = 8;
        chase_next  = 0;
        while (verified[8] < 300) @(posedge clk);
        repeat (3000) @(posedge clk);
        if (verified[8] >= frame_size[8]) $fatal(1, "third frame completed without a release");
        if (u_ring.used_r != 12'(RING_ENTRIES)) $fatal(1, "ring not full while the writer waits");
        $display("ring full: writer waits at entry %0d of frame %0d", verified[8], frame_id[8]);
        void'(resident.pop_front());
        release_ring();
        wait_verified(8);
        resident.push_back(8);
      end
    join
    random_read_percent = 0;
    while (resident.size() > 0) begin
      void'(resident.pop_front());
      release_ring();
    end

    // Backpressure on every link. It stops when the frame has been read back,
    // because a gate pattern left behind could block a link for good.
    fork
      while (verified[9] < frame_size[9]) begin
        @(negedge clk);
        allow = 4'($urandom);
      end
      run_frame_set(9, 9);
      chase_frames(9, 9, 1'b0);
    join
    allow = '1;
    void'(resident.pop_front());
    release_ring();

    // Reset in mid-frame, then a frame announced in the first cycle after reset.
    // Every unit registers its reset, so that cycle comes one after rst_n rises.
    fork
      run_frame_set(10, 10);
      begin
        chase_frame = 10;
        chase_next  = 0;
        while (verified[10] < 50) @(posedge clk);
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    gram_queue.delete();
    order.delete();
    qr_in_index = 0;
    h_index = 0;
    qr_out_index = 0;
    write_index = 0;
    chase_frame = -1;
    rst_n = 1'b1;
    expect_frame(11);
    @(negedge clk);
    announce(11, 1'b0, 1'b1);
    chase_frames(11, 11, 1'b0);
    if (ring_base[11] != 0) $fatal(1, "first frame after reset starts at entry %0d", ring_base[11]);
    repeat (800) @(posedge clk);

    // singular matrices with the floor off
    noise_floor = 16'(frame_floor[12]);
    fork
      run_frame_set(12, 12);
      chase_frames(12, 12, 1'b0);
    join
    repeat (800) @(posedge clk);
    if (gram_queue.size() != 0) $fatal(1, "gram did not release every frame");

    $display("worst R^H R error against A^H A: %0.2f LSB", worst_recon);
    $display("%0d subcarriers with a sigma^2 different from their neighbour's", sigma_changes);
    if (sigma_changes == 0) $fatal(1, "sigma^2 never changed between neighbouring subcarriers");
    $display("worst relative W error %g, worst G error %g, worst noise gain error %g", worst_w,
             worst_g, worst_ngain);
    $display("detector output error: %0.2f dB over %0d subcarriers with condition up to 1000",
             10.0 * $log10(err_sum / sym_sum), target_entries);
    for (int kind = 2; kind < 7; kind++) begin
      if (corner_sym[kind] > 0.0) begin
        $display("  corner kind %0d: detector output error %0.2f dB", kind, 10.0 * $log10
                 ((corner_err[kind] + 1.0e-30) / corner_sym[kind]));
      end
    end
    if (10.0 * $log10(err_sum / sym_sum) > OUTPUT_ERROR_DB)
      $fatal(1, "detector output error target missed");
    $display("%0d entries checked, %0d gains saturated", checked_entries, saturated_gains);
    $display("TEST PASSED");
    $finish;
  end

endmodule
