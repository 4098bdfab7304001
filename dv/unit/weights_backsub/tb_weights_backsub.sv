module tb_weights_backsub;
  import bnc_pkg::*;
  import bnc_weights_pkg::*;

  localparam int DIRECTED_CASES = 64;
  localparam int BIAS_CASES = 256;
  localparam int CASES = DIRECTED_CASES + BIAS_CASES;
  localparam longint WATCHDOG_CYCLES = 60000;
  localparam real LSB = 1.0 / real'(1 << MANT_FRAC);
  localparam real X_LIMIT = real'((1 << (X_W - 1)) - 1) / real'(1 << X_FRAC);
  localparam real W_TOLERANCE = 2.0e-4;
  localparam real X_LSB = 1.0 / real'(1 << X_FRAC);
  // Rounding Z half up from 21 to 18 fraction bits on entry leaves a mean error of about +0.1 LSB.
  // Truncation in the internal cells would add half an LSB per cell, about -0.75 LSB over the rows.
  localparam real BIAS_BOUND_LSB = 0.2;
  localparam int RESET_AFTER = 40;
  localparam int KIND_RANDOM = 0;
  localparam int KIND_ZERO = 1;
  localparam int KIND_LARGE = 2;
  localparam int KIND_SINGULAR = 3;
  localparam int KIND_BIAS = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic qr_valid;
  logic qr_ready;
  qr_out_t qr_data;
  logic h_valid;
  logic h_ready;
  h_pass_t h_data;
  logic wr_valid;
  logic wr_ready;
  logic ring_ready;
  logic allow;
  weight_tag_t wr_tag;
  weight_entry_t wr_data;
  logic rd_valid;
  ring_addr_t rd_entry;
  weight_entry_t rd_data;
  weight_progress_t progress;

  assign wr_ready = ring_ready & allow;

  bnc_backsub dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_qr_valid(qr_valid),
      .o_qr_ready(qr_ready),
      .i_qr_data (qr_data),
      .i_h_valid (h_valid),
      .o_h_ready (h_ready),
      .i_h_data  (h_data),
      .o_wr_valid(wr_valid),
      .i_wr_ready(wr_ready),
      .o_wr_tag  (wr_tag),
      .o_wr_data (wr_data)
  );

  bnc_weight_ring u_ring (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid & allow),
      .o_wr_ready(ring_ready),
      .i_wr_tag  (wr_tag),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_entry(rd_entry),
      .o_rd_data (rd_data),
      .o_progress(progress),
      .i_release (1'b0)
  );

  // directed inputs: upper triangular r, z, h_n and sigma_n^2 in Q3.21
  qr_out_t case_qr[CASES];
  h_pass_t case_h[CASES];
  int case_kind[CASES];

  function automatic logic signed [MANT_W-1:0] q21(real value);
    return MANT_W'($rtoi(value * real'(1 << MANT_FRAC) + (value < 0.0 ? -0.5 : 0.5)));
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom_range(1000000)) / 1000000.0;
  endfunction

  task automatic build_cases();
    for (int n = 0; n < CASES; n++) begin
      int kind;
      kind = n < 4 ? n : (n < DIRECTED_CASES ? KIND_RANDOM : KIND_BIAS);
      case_kind[n] = kind;
      case_qr[n] = '0;
      case_h[n] = '0;
      for (int i = 0; i < 4; i++) begin
        case_qr[n].r_diag[i] = q21(uniform(0.2, 1.5));
        for (int ant = 0; ant < 4; ant++) begin
          case_qr[n].z[i][ant].re = q21(uniform(-1.0, 1.0));
          case_qr[n].z[i][ant].im = q21(uniform(-1.0, 1.0));
          case_h[n].h[ant][i].re  = q21(uniform(-1.0, 1.0));
          case_h[n].h[ant][i].im  = q21(uniform(-1.0, 1.0));
        end
      end
      for (int k = 0; k < OFFDIAG; k++) begin
        case_qr[n].r_offdiag[k].re = q21(uniform(-0.5, 0.5));
        case_qr[n].r_offdiag[k].im = q21(uniform(-0.5, 0.5));
      end
      case_h[n].noise_var = q21(uniform(0.0, 0.01));
      case (kind)
        KIND_ZERO: case_qr[n].z = '0;
        KIND_LARGE: begin
          // small pivots and a large variance: every gain and noise gain saturates
          for (int i = 0; i < 4; i++) begin
            case_qr[n].r_diag[i] = q21(1.0 / 128.0);
            for (int ant = 0; ant < 4; ant++) begin
              case_qr[n].z[i][ant].re = i == ant ? q21(0.5) : '0;
              case_qr[n].z[i][ant].im = '0;
              case_h[n].h[ant][i].re  = i == ant ? q21(0.5) : '0;
              case_h[n].h[ant][i].im  = '0;
            end
          end
          case_qr[n].r_offdiag = '0;
          case_h[n].noise_var  = q21(1.0);
        end
        KIND_SINGULAR: case_qr[n].r_diag[3] = '0;
        KIND_BIAS: begin
          // well conditioned, and W small enough to keep every fraction bit of the solution
          for (int i = 0; i < 4; i++) begin
            case_qr[n].r_diag[i] = q21(uniform(0.5, 1.0));
            for (int ant = 0; ant < 4; ant++) begin
              case_qr[n].z[i][ant].re = q21(uniform(-0.1, 0.1));
              case_qr[n].z[i][ant].im = q21(uniform(-0.1, 0.1));
            end
          end
          for (int k = 0; k < OFFDIAG; k++) begin
            case_qr[n].r_offdiag[k].re = q21(uniform(-0.25, 0.25));
            case_qr[n].r_offdiag[k].im = q21(uniform(-0.25, 0.25));
          end
        end
        default: ;
      endcase
      case_qr[n].tag.frame_id = 8'd7;
      case_qr[n].tag.sc = sc_t'(n);
      case_qr[n].tag.first = n == 0;
      case_qr[n].tag.last = n == CASES - 1;
      case_qr[n].exponent = EXP_W'(n % 9 - 3);
      case_h[n].tag = case_qr[n].tag;
      case_h[n].exponent = case_qr[n].exponent;
    end
  endtask

  function automatic real saturate(real value, real low, real high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // x = r^-1 z in double precision, rows saturated as the format does
  task automatic solve_rows(int n, output real x_re[4][4], output real x_im[4][4]);
    for (int ant = 0; ant < 4; ant++) begin
      for (int i = 3; i >= 0; i--) begin
        real acc_re;
        real acc_im;
        real r;
        acc_re = real'(case_qr[n].z[i][ant].re) * LSB;
        acc_im = real'(case_qr[n].z[i][ant].im) * LSB;
        for (int j = i + 1; j < 4; j++) begin
          real r_re;
          real r_im;
          r_re = real'(case_qr[n].r_offdiag[offdiag_index(2'(i), 2'(j))].re) * LSB;
          r_im = real'(case_qr[n].r_offdiag[offdiag_index(2'(i), 2'(j))].im) * LSB;
          acc_re -= r_re * x_re[j][ant] - r_im * x_im[j][ant];
          acc_im -= r_re * x_im[j][ant] + r_im * x_re[j][ant];
        end
        r = real'(case_qr[n].r_diag[i]) * LSB;
        if (r == 0.0) begin
          x_re[i][ant] = acc_re > 0.0 ? X_LIMIT : (acc_re < 0.0 ? -X_LIMIT : 0.0);
          x_im[i][ant] = acc_im > 0.0 ? X_LIMIT : (acc_im < 0.0 ? -X_LIMIT : 0.0);
        end else begin
          x_re[i][ant] = saturate(acc_re / r, -X_LIMIT, X_LIMIT);
          x_im[i][ant] = saturate(acc_im / r, -X_LIMIT, X_LIMIT);
        end
      end
    end
  endtask

  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    for (int k = 0; k < (exponent < 0 ? -exponent : exponent); k++) begin
      value = exponent < 0 ? value / 2.0 : value * 2.0;
    end
    return value;
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction


  int  checked;
  int  total_checked;
  real bias_sum;
  int  bias_count;
  int  saturated_ngain;
  int  saturated_gain;

  task automatic check(int n, weight_entry_t entry);
    real x_re[4][4];
    real x_im[4][4];
    real scale;
    real sigma;
    real largest;
    solve_rows(n, x_re, x_im);
    scale   = pow2(int'(entry.exponent) + int'(case_qr[n].exponent));
    sigma   = real'(case_h[n].noise_var) * LSB;
    largest = 0.0;
    for (int i = 0; i < 4; i++) begin
      for (int ant = 0; ant < 4; ant++) begin
        if (abs_real(x_re[i][ant]) > largest) largest = abs_real(x_re[i][ant]);
        if (abs_real(x_im[i][ant]) > largest) largest = abs_real(x_im[i][ant]);
      end
    end
    if (case_kind[n] == KIND_ZERO) begin
      if (entry.w != '0 || entry.g != '0 || entry.noise_gain != '0)
        $fatal(1, "case %0d: zero z", n);
      if (int'(entry.exponent) != -34 - int'(case_qr[n].exponent)) begin
        $fatal(1, "case %0d: exponent %0d for zero weights", n, entry.exponent);
      end
    end
    for (int i = 0; i < 4; i++) begin
      real norm;
      real ngain;
      norm = 0.0;
      for (int ant = 0; ant < 4; ant++) begin
        real hw_re;
        real hw_im;
        hw_re = real'(entry.w[i][ant].re) * scale;
        hw_im = real'(entry.w[i][ant].im) * scale;
        if (abs_real(
                hw_re - x_re[i][ant]
            ) > W_TOLERANCE * (1.0 + largest) || abs_real(
                hw_im - x_im[i][ant]
            ) > W_TOLERANCE * (1.0 + largest)) begin
          $fatal(1, "case %0d: w(%0d,%0d) is (%f, %f), expected (%f, %f)", n, i, ant, hw_re, hw_im,
                 x_re[i][ant], x_im[i][ant]);
        end
        if (case_kind[n] == KIND_BIAS) begin
          bias_sum += (hw_re - x_re[i][ant] + hw_im - x_im[i][ant]) / X_LSB;
          bias_count += 2;
        end
        norm += x_re[i][ant] ** 2 + x_im[i][ant] ** 2;
      end
      ngain = saturate(sigma * norm, 0.0, real'((1 << NGAIN_W) - 1) / real'(1 << NGAIN_FRAC));
      if (abs_real(
              real'(entry.noise_gain[i]) / real'(1 << NGAIN_FRAC) - ngain
          ) > 1.0e-4 * (1.0 + ngain)) begin
        $fatal(1, "case %0d: noise gain %0d is %0d, expected %f", n, i, entry.noise_gain[i], ngain);
      end
      if (entry.noise_gain[i] == {NGAIN_W{1'b1}}) saturated_ngain++;
      for (int l = 0; l < 4; l++) begin
        real g_re;
        real g_im;
        real limit;
        g_re = 0.0;
        g_im = 0.0;
        for (int ant = 0; ant < 4; ant++) begin
          real h_re;
          real h_im;
          h_re = real'(case_h[n].h[ant][l].re) * LSB;
          h_im = real'(case_h[n].h[ant][l].im) * LSB;
          g_re += x_re[i][ant] * h_re - x_im[i][ant] * h_im;
          g_im += x_re[i][ant] * h_im + x_im[i][ant] * h_re;
        end
        limit = real'((1 << (GAIN_W - 1)) - 1) / real'(1 << GAIN_FRAC);
        g_re  = saturate(g_re, -limit - 1.0 / real'(1 << GAIN_FRAC), limit);
        g_im  = saturate(g_im, -limit - 1.0 / real'(1 << GAIN_FRAC), limit);
        if (abs_real(
                real'(entry.g[i][l].re) / real'(1 << GAIN_FRAC) - g_re
            ) > 1.0e-3 * (1.0 + largest) || abs_real(
                real'(entry.g[i][l].im) / real'(1 << GAIN_FRAC) - g_im
            ) > 1.0e-3 * (1.0 + largest)) begin
          $fatal(1, "case %0d: g(%0d,%0d) is (%0d, %0d), expected (%f, %f)", n, i, l,
                 entry.g[i][l].re, entry.g[i][l].im, g_re, g_im);
        end
        if (entry.g[i][l].re == 18'sh1ffff || entry.g[i][l].re == -18'sh20000) saturated_gain++;
      end
    end
    checked++;
    total_checked++;
  endtask

  // The unit registers i_rst_n, so it enters and leaves reset one cycle after
  // rst_n falls and rises. unit_rst_n follows the unit's own reset.
  logic unit_rst_n;
  logic unit_rst_n_last;
  logic first_out;
  int   first_taken;

  always @(posedge clk) begin
    unit_rst_n <= rst_n;
    unit_rst_n_last <= unit_rst_n;
  end

  assign first_out = unit_rst_n === 1'b1 && unit_rst_n_last === 1'b0;

  always @(posedge clk) begin
    if (unit_rst_n === 1'b0 && (qr_ready !== 1'b0 || h_ready !== 1'b0 || wr_valid !== 1'b0)) begin
      $fatal(1, "handshake not low in reset: qr_ready %b h_ready %b wr_valid %b", qr_ready,
             h_ready, wr_valid);
    end
    if (first_out) begin
      if (!(qr_valid && h_valid)) $fatal(1, "no transfer offered after reset");
      if (qr_ready !== 1'b1 || h_ready !== 1'b1) begin
        $fatal(1, "transfer in the first cycle after reset not taken: qr_ready %b h_ready %b",
               qr_ready, h_ready);
      end
      first_taken++;
    end
  end

  // driver with gaps, ring link with random stalls
  int send_qr;
  int send_h;
  longint cycle;
  int gap_percent;
  int stall_percent;
  bit hold_ring;
  bit pause_reads;
  int reset_wait;
  enum {
    RESET_IDLE,
    RESET_DRAIN,
    RESET_HOLD,
    RESET_LOW,
    RESET_DONE
  } reset_state;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: cycle limit");
    if (unit_rst_n !== 1'b1) begin
      send_qr <= 0;
      send_h  <= 0;
    end else begin
      if (qr_valid && qr_ready) send_qr <= send_qr + 1;
      if (h_valid && h_ready) send_h <= send_h + 1;
    end
    // each input has one holding register, and the array takes the two together
    if (send_qr > send_h + 1 || send_h > send_qr + 1) begin
      $fatal(1, "one input ran %0d subcarriers ahead of the other", send_qr > send_h ?
             send_qr - send_h : send_h - send_qr);
    end
  end

  // Reset in mid-traffic, with an entry waiting at the ring. Reads stop first
  // and drain, because the ring drops a read issued just before its reset.
  // Every case is sent again after the reset.
  initial begin
    reset_state = RESET_IDLE;
    hold_ring = 1'b0;
    pause_reads = 1'b0;
  end

  always @(negedge clk) begin
    case (reset_state)
      RESET_IDLE:
      if (rst_n && checked >= RESET_AFTER) begin
        pause_reads = 1'b1;
        reset_wait = 2 * WEIGHT_RD_LATENCY;
        reset_state = RESET_DRAIN;
      end
      RESET_DRAIN:
      if (reset_wait > 0) begin
        reset_wait--;
      end else if (wr_valid === 1'b1) begin
        hold_ring   = 1'b1;
        reset_state = RESET_HOLD;
      end
      RESET_HOLD: begin
        if (wr_valid !== 1'b1) $fatal(1, "wr_valid dropped under backpressure");
        if (checked >= CASES) $fatal(1, "reset came after the last case");
        rst_n = 1'b0;
        reset_wait = 3;
        reset_state = RESET_LOW;
      end
      RESET_LOW:
      if (reset_wait > 0) begin
        reset_wait--;
      end else begin
        checked = 0;
        rst_n = 1'b1;
        hold_ring = 1'b0;
        pause_reads = 1'b0;
        reset_state = RESET_DONE;
      end
      default: ;
    endcase
    allow <= !hold_ring && $urandom_range(99) >= stall_percent;
  end

  // the held entry is still offered in the cycle in which rst_n falls
  always @(posedge clk) begin
    if (reset_state == RESET_LOW && rst_n === 1'b0 && unit_rst_n === 1'b1 && wr_valid !== 1'b1) begin
      $fatal(1, "unit left the transfer before its reset");
    end
  end

  always @(negedge clk) begin
    qr_valid <= send_qr < CASES && (first_out || $urandom_range(99) >= gap_percent);
    h_valid <= send_h < CASES && (first_out || $urandom_range(99) >= gap_percent);
    qr_data <= case_qr[send_qr<CASES?send_qr : 0];
    h_data <= case_h[send_h<CASES?send_h : 0];
  end

  // reader chasing the progress report
  int read_next;
  int read_pipe[WEIGHT_RD_LATENCY];
  bit read_valid_pipe[WEIGHT_RD_LATENCY];

  always @(negedge clk) begin
    rd_valid <= 1'b0;
    if (!rst_n) begin
      read_next <= 0;
    end else if (!pause_reads && progress.valid && read_next < int'(progress.written)) begin
      rd_valid  <= 1'b1;
      rd_entry  <= ring_addr_t'(int'(progress.base) + read_next);
      read_next <= read_next + 1;
    end
  end

  always @(posedge clk) begin
    read_valid_pipe[0] <= rd_valid;
    read_pipe[0] <= read_next - 1;
    for (int stage = 1; stage < WEIGHT_RD_LATENCY; stage++) begin
      read_valid_pipe[stage] <= read_valid_pipe[stage-1];
      read_pipe[stage] <= read_pipe[stage-1];
    end
    if (read_valid_pipe[WEIGHT_RD_LATENCY-1]) check(read_pipe[WEIGHT_RD_LATENCY-1], rd_data);
  end

  initial begin
    process::self().srandom(20263);
    build_cases();
    cycle = 0;
    send_qr = 0;
    send_h = 0;
    read_next = 0;
    bias_sum = 0.0;
    bias_count = 0;
    gap_percent = 30;
    stall_percent = 50;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (reset_state != RESET_DONE || checked < CASES) @(posedge clk);
    if (first_taken != 2) $fatal(1, "%0d first-cycle transfers after reset, expected 2", first_taken);
    if (saturated_ngain == 0 || saturated_gain == 0) $fatal(1, "saturation was not reached");
    $display("mean signed W error %0.3f LSB of the solution over %0d values",
             bias_sum / bias_count, bias_count);
    if (bias_sum / bias_count > BIAS_BOUND_LSB || bias_sum / bias_count < -BIAS_BOUND_LSB) begin
      $fatal(1, "W is biased by %0.3f LSB", bias_sum / bias_count);
    end
    $display("%0d cases checked, %0d noise gains and %0d gains saturated", total_checked,
             saturated_ngain, saturated_gain);
    $display("TEST PASSED");
    $finish;
  end

endmodule
