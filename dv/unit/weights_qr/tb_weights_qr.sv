module tb_weights_qr;
  import bnc_pkg::*;
  import bnc_weights_pkg::*;

  localparam int MAX_CASES = 1024;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam real LSB = 1.0 / real'(1 << MANT_FRAC);
  localparam real X_SCALE = real'(1 << 24);
  // one rotation leaves a few LSBs per element, six of them and r^H r add up to this
  localparam real RECON_BOUND_LSB = 32.0;
  localparam real X_REL_BOUND = 2.0e-3;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  qr_in_t in_data;
  logic out_valid;
  logic out_ready;
  qr_out_t out_data;

  bnc_qr dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // lone cordic cores, set up as cordic 1 and cordic 4 of the rotation sub-unit
  localparam int CORDIC_LATENCY = CORDIC_LAT_COMP;
  localparam int CORDIC_CASES = 400;
  localparam real ANGLE_LSB = 3.14159265358979323846 / real'(1 << (ANGLE_W - 1));
  localparam real COEF_LSB = 1.0 / real'(1 << COEF_FRAC);
  localparam real CORDIC_TOLERANCE_LSB = 8.0;
  localparam real ANGLE_TOLERANCE_LSB = 64.0;

  logic signed [MANT_W-1:0] vector_x;
  logic signed [MANT_W-1:0] vector_y;
  logic signed [MANT_W-1:0] vector_magnitude;
  logic signed [MANT_W-1:0] vector_residue;
  logic signed [ANGLE_W-1:0] vector_phase;
  logic signed [COEF_W-1:0] rotate_x;
  logic signed [COEF_W-1:0] rotate_y;
  logic signed [ANGLE_W-1:0] rotate_angle;
  logic signed [COEF_W-1:0] rotated_x;
  logic signed [COEF_W-1:0] rotated_y;
  logic signed [ANGLE_W-1:0] rotated_angle;
  logic unused_vector_side;
  logic unused_rotate_side;

  bnc_cordic #(
      .VECTORING (1'b1),
      .PREROTATE (1'b1),
      .COMPENSATE(1'b1),
      .IO_W      (MANT_W),
      .IN_FRAC   (MANT_FRAC),
      .OUT_FRAC  (MANT_FRAC),
      .SIDE_W    (1)
  ) u_vector (
      .i_clk    (clk),
      .i_advance(1'b1),
      .i_x      (vector_x),
      .i_y      (vector_y),
      .i_z      ('0),
      .i_side   (1'b0),
      .o_x      (vector_magnitude),
      .o_y      (vector_residue),
      .o_z      (vector_phase),
      .o_side   (unused_vector_side)
  );

  bnc_cordic #(
      .VECTORING (1'b0),
      .PREROTATE (1'b1),
      .COMPENSATE(1'b1),
      .IO_W      (COEF_W),
      .IN_FRAC   (COEF_FRAC),
      .OUT_FRAC  (COEF_FRAC),
      .SIDE_W    (1)
  ) u_rotate (
      .i_clk    (clk),
      .i_advance(1'b1),
      .i_x      (rotate_x),
      .i_y      (rotate_y),
      .i_z      (rotate_angle),
      .i_side   (1'b0),
      .o_x      (rotated_x),
      .o_y      (rotated_y),
      .o_z      (rotated_angle),
      .o_side   (unused_rotate_side)
  );

  // cases
  int num_cases;
  qr_in_t case_in[MAX_CASES];
  int case_kind[MAX_CASES];
  int case_check[MAX_CASES];
  longint case_condition[MAX_CASES];
  real a_re[MAX_CASES][4][4];
  real a_im[MAX_CASES][4][4];
  real x_re[MAX_CASES][4][4];
  real x_im[MAX_CASES][4][4];

  task automatic load_cases(string path);
    int fd;
    int code;
    longint value_re;
    longint value_im;
    int diag_value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", num_cases);
    if (num_cases > MAX_CASES) $fatal(1, "too many cases");
    for (int n = 0; n < num_cases; n++) begin
      case_in[n] = '0;
      code = $fscanf(fd, "%d %d %d", case_kind[n], case_check[n], case_condition[n]);
      for (int l = 0; l < 4; l++) begin
        code = $fscanf(fd, "%d", diag_value);
        case_in[n].diag[l] = MANT_W'(diag_value);
        a_re[n][l][l] = real'(diag_value) * LSB;
        a_im[n][l][l] = 0.0;
      end
      for (int k = 0; k < OFFDIAG; k++) begin
        int i;
        int j;
        code = $fscanf(fd, "%d %d", value_re, value_im);
        case_in[n].offdiag[k].re = MANT_W'(value_re);
        case_in[n].offdiag[k].im = MANT_W'(value_im);
        i = k < 3 ? 0 : (k < 5 ? 1 : 2);
        j = k < 3 ? k + 1 : (k < 5 ? k - 1 : 3);
        a_re[n][i][j] = real'(value_re) * LSB;
        a_im[n][i][j] = real'(value_im) * LSB;
        a_re[n][j][i] = real'(value_re) * LSB;
        a_im[n][j][i] = -real'(value_im) * LSB;
      end
      for (int l = 0; l < 4; l++) begin
        for (int ant = 0; ant < 4; ant++) begin
          code = $fscanf(fd, "%d %d", value_re, value_im);
          case_in[n].hh[l][ant].re = MANT_W'(value_re);
          case_in[n].hh[l][ant].im = MANT_W'(value_im);
        end
      end
      for (int l = 0; l < 4; l++) begin
        for (int ant = 0; ant < 4; ant++) begin
          code = $fscanf(fd, "%d %d", value_re, value_im);
          x_re[n][l][ant] = real'(value_re) / X_SCALE;
          x_im[n][l][ant] = real'(value_im) / X_SCALE;
        end
      end
      case_in[n].tag.sc = sc_t'(n);
      case_in[n].tag.frame_id = frame_id_t'(n >> SC_W);
      case_in[n].exponent = EXP_W'(n % 23 - 4);
      if (code != 2) $fatal(1, "short case file at case %0d", n);
    end
    $fclose(fd);
  endtask

  // checks
  real worst_recon;
  real worst_x;
  real worst_x_condition;
  int  checked;
  int  checked_x;

  function automatic real to_real(logic signed [MANT_W-1:0] value);
    return real'(value) * LSB;
  endfunction

  task automatic check_output(int n, qr_out_t result);
    real r_re[4][4];
    real r_im[4][4];
    real hw_re[4][4];
    real hw_im[4][4];
    real recon;
    real error_sum;
    real ref_sum;
    if (result.tag.sc != sc_t'(n) || result.exponent != EXP_W'(n % 23 - 4)) begin
      $fatal(1, "case %0d: output out of order (sc %0d)", n, result.tag.sc);
    end
    if (result.pivot_error) $fatal(1, "case %0d: pivot error flagged", n);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        r_re[i][j] = 0.0;
        r_im[i][j] = 0.0;
      end
      r_re[i][i] = real'(result.r_diag[i]) * LSB;
    end
    for (int k = 0; k < OFFDIAG; k++) begin
      int i;
      int j;
      i = k < 3 ? 0 : (k < 5 ? 1 : 2);
      j = k < 3 ? k + 1 : (k < 5 ? k - 1 : 3);
      r_re[i][j] = to_real(result.r_offdiag[k].re);
      r_im[i][j] = to_real(result.r_offdiag[k].im);
    end

    // r^h r against a^h a, since a = q r
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        real sum_re;
        real sum_im;
        real gram_re;
        real gram_im;
        real diff;
        sum_re  = 0.0;
        sum_im  = 0.0;
        gram_re = 0.0;
        gram_im = 0.0;
        for (int k = 0; k < 4; k++) begin
          sum_re += r_re[k][i] * r_re[k][j] + r_im[k][i] * r_im[k][j];
          sum_im += r_re[k][i] * r_im[k][j] - r_im[k][i] * r_re[k][j];
          gram_re += a_re[n][k][i] * a_re[n][k][j] + a_im[n][k][i] * a_im[n][k][j];
          gram_im += a_re[n][k][i] * a_im[n][k][j] - a_im[n][k][i] * a_re[n][k][j];
        end
        diff  = (sum_re - gram_re) ** 2 + (sum_im - gram_im) ** 2;
        recon = $sqrt(diff) / LSB;
        if (recon > worst_recon) worst_recon = recon;
        if (recon > RECON_BOUND_LSB) begin
          $fatal(1, "case %0d: R^H R differs from A^H A by %0.1f LSB at (%0d,%0d)", n, recon, i, j);
        end
      end
    end

    // x = r^-1 z against numpy
    if (case_check[n] != 0) begin
      error_sum = 0.0;
      ref_sum   = 0.0;
      for (int ant = 0; ant < 4; ant++) begin
        for (int i = 3; i >= 0; i--) begin
          real acc_re;
          real acc_im;
          acc_re = to_real(result.z[i][ant].re);
          acc_im = to_real(result.z[i][ant].im);
          for (int j = i + 1; j < 4; j++) begin
            acc_re -= r_re[i][j] * hw_re[j][ant] - r_im[i][j] * hw_im[j][ant];
            acc_im -= r_re[i][j] * hw_im[j][ant] + r_im[i][j] * hw_re[j][ant];
          end
          hw_re[i][ant] = acc_re / r_re[i][i];
          hw_im[i][ant] = acc_im / r_re[i][i];
          error_sum += (hw_re[i][ant] - x_re[n][i][ant]) ** 2 + (hw_im[i][ant] - x_im[n][i][ant]) ** 2;
          ref_sum += x_re[n][i][ant] ** 2 + x_im[n][i][ant] ** 2;
        end
      end
      if (ref_sum > 0.0) begin
        real relative;
        relative = $sqrt(error_sum / ref_sum);
        if (relative > worst_x) begin
          worst_x = relative;
          worst_x_condition = real'(case_condition[n]);
        end
        if (relative > X_REL_BOUND) begin
          $fatal(1, "case %0d (kind %0d, condition %0d): relative error of R^-1 Z is %g", n,
                 case_kind[n], case_condition[n], relative);
        end
        checked_x++;
      end
    end
    checked++;
  endtask

  // cordic cases: full-scale corners first, then random vectors up to full scale
  logic signed [MANT_W-1:0] cordic_in_x[CORDIC_CASES];
  logic signed [MANT_W-1:0] cordic_in_y[CORDIC_CASES];
  logic signed [ANGLE_W-1:0] cordic_in_angle[CORDIC_CASES];
  int cordic_saturated_high;
  int cordic_saturated_low;
  real worst_cordic;

  function automatic real clamp(real value, real low, real high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic real wrap_angle(real value);
    real turn;
    turn = real'(1 << ANGLE_W);
    while (value >= turn / 2.0) value -= turn;
    while (value < -turn / 2.0) value += turn;
    return value;
  endfunction

  task automatic build_cordic_cases();
    logic signed [MANT_W-1:0] top;
    logic signed [MANT_W-1:0] bottom;
    logic signed [MANT_W-1:0] corner_x[8];
    logic signed [MANT_W-1:0] corner_y[8];
    top = {1'b0, {(MANT_W - 1) {1'b1}}};
    bottom = {1'b1, {(MANT_W - 1) {1'b0}}};
    corner_x = '{top, bottom, top, bottom, top, top, bottom, '0};
    corner_y = '{top, bottom, bottom, top, '0, MANT_W'(1), '0, bottom};
    for (int n = 0; n < CORDIC_CASES; n++) begin
      if (n < 8) begin
        cordic_in_x[n] = corner_x[n];
        cordic_in_y[n] = corner_y[n];
      end else begin
        int bits;
        bits = 10 + $urandom_range(MANT_W - 10);
        cordic_in_x[n] = MANT_W'($signed($urandom) >>> (32 - bits));
        cordic_in_y[n] = MANT_W'($signed($urandom) >>> (32 - bits));
      end
      cordic_in_angle[n] = ANGLE_W'($urandom);
    end
  endtask

  task automatic check_cordic_value(string name, int n, real hardware, real ideal, real low,
                                    real high, real tolerance);
    real expected;
    real error;
    expected = clamp(ideal, low, high);
    error = hardware - expected;
    if (error < 0.0) error = -error;
    if (error > worst_cordic) worst_cordic = error;
    if (error > tolerance) begin
      $fatal(1, "cordic case %0d: %s is %0.0f, expected %0.1f", n, name, hardware, expected);
    end
    if (ideal > high + tolerance && hardware == high) cordic_saturated_high++;
    if (ideal < low - tolerance && hardware == low) cordic_saturated_low++;
  endtask

  // both cores take a case every cycle, and case n leaves CORDIC_LATENCY cycles later
  task automatic run_cordic();
    real mant_high;
    real mant_low;
    real coef_high;
    real coef_low;
    mant_high = real'((1 << (MANT_W - 1)) - 1);
    mant_low = -real'(1 << (MANT_W - 1));
    coef_high = real'((1 << (COEF_W - 1)) - 1);
    coef_low = -real'(1 << (COEF_W - 1));
    cordic_saturated_high = 0;
    cordic_saturated_low = 0;
    worst_cordic = 0.0;
    for (int step = 0; step < CORDIC_CASES + CORDIC_LATENCY; step++) begin
      @(negedge clk);
      if (step >= CORDIC_LATENCY) begin
        int  n;
        real x;
        real y;
        real angle;
        n = step - CORDIC_LATENCY;
        x = real'(cordic_in_x[n]);
        y = real'(cordic_in_y[n]);
        check_cordic_value("magnitude", n, real'(vector_magnitude), $sqrt(x * x + y * y), mant_low,
                           mant_high, CORDIC_TOLERANCE_LSB);
        check_cordic_value("residue", n, real'(vector_residue), 0.0, mant_low, mant_high,
                           CORDIC_TOLERANCE_LSB);
        if (cordic_in_x[n] != '0 || cordic_in_y[n] != '0) begin
          real phase_error;
          real phase_tolerance;
          // a short vector resolves its phase more coarsely
          phase_tolerance = ANGLE_TOLERANCE_LSB +
              2.0 * CORDIC_TOLERANCE_LSB / $sqrt(x * x + y * y) / ANGLE_LSB;
          phase_error = wrap_angle(real'(vector_phase) - $atan2(y, x) / ANGLE_LSB);
          if (phase_error > phase_tolerance || phase_error < -phase_tolerance) begin
            $fatal(1, "cordic case %0d: phase off by %0.0f angle LSBs", n, phase_error);
          end
        end
        angle = real'(cordic_in_angle[n]) * ANGLE_LSB;
        check_cordic_value("rotated x", n, real'(rotated_x), x * $cos(angle) - y * $sin(angle),
                           coef_low, coef_high, CORDIC_TOLERANCE_LSB);
        check_cordic_value("rotated y", n, real'(rotated_y), x * $sin(angle) + y * $cos(angle),
                           coef_low, coef_high, CORDIC_TOLERANCE_LSB);
      end
      if (step < CORDIC_CASES) begin
        vector_x = cordic_in_x[step];
        vector_y = cordic_in_y[step];
        rotate_x = cordic_in_x[step];
        rotate_y = cordic_in_y[step];
        rotate_angle = cordic_in_angle[step];
      end
    end
    if (cordic_saturated_high == 0 || cordic_saturated_low == 0) begin
      $fatal(1, "cordic saturation not reached (%0d high, %0d low)", cordic_saturated_high,
             cordic_saturated_low);
    end
    $display(
        "cordic: %0d cases, worst error %0.1f LSB, %0d outputs at the upper limit, %0d at the lower",
        CORDIC_CASES, worst_cordic, cordic_saturated_high, cordic_saturated_low);
  endtask

  // stimulus control
  int send_index;
  int expect_queue[$];
  longint accept_cycle[MAX_CASES];
  longint cycle;
  int valid_gap_percent;
  int ready_low_percent;
  bit sending;
  longint first_out_cycle;
  longint last_out_cycle;
  int out_count;
  longint latency_min;
  longint latency_max;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // The unit registers i_rst_n, so it is in reset from the cycle after
  // rst_n falls to the cycle after rst_n rises.
  logic unit_rst_n;
  logic unit_rst_n_last;
  longint reset_end_cycle;
  longint first_offer_cycle;
  longint first_take_cycle;
  int first_take_index;

  always @(posedge clk) begin
    unit_rst_n <= rst_n;
    unit_rst_n_last <= unit_rst_n;
  end

  always @(posedge clk) begin
    if (unit_rst_n === 1'b0 && (in_ready !== 1'b0 || out_valid !== 1'b0)) begin
      $fatal(1, "handshake not low in reset: o_ready %b, o_valid %b", in_ready, out_valid);
    end
  end

  // first input offered and taken after each reset
  always @(posedge clk) begin
    if (unit_rst_n && !unit_rst_n_last) begin
      reset_end_cycle = cycle;
      first_offer_cycle = -1;
      first_take_cycle = -1;
    end
    if (unit_rst_n && in_valid && first_offer_cycle < 0) first_offer_cycle = cycle;
    if (unit_rst_n && in_valid && in_ready && first_take_cycle < 0) begin
      first_take_cycle = cycle;
      first_take_index = send_index;
    end
  end

  // driver
  always @(posedge clk) begin
    if (unit_rst_n && in_valid && in_ready) begin
      expect_queue.push_back(send_index);
      accept_cycle[send_index] = cycle;
      send_index <= send_index + 1;
    end
  end

  always @(negedge clk) begin
    in_valid  <= sending && send_index < num_cases && ($urandom_range(99) >= valid_gap_percent);
    in_data   <= case_in[send_index<num_cases?send_index : 0];
    out_ready <= $urandom_range(99) >= ready_low_percent;
  end

  // monitor
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      expect_queue.delete();
    end else if (out_valid && out_ready) begin
      int n;
      longint latency;
      if (expect_queue.size() == 0) $fatal(1, "output with nothing outstanding");
      n = expect_queue.pop_front();
      check_output(n, out_data);
      latency = cycle - accept_cycle[n];
      if (out_count == 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      out_count++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
  end

  task automatic run_all(int gap, int low);
    valid_gap_percent = gap;
    ready_low_percent = low;
    out_count = 0;
    latency_min = 64'h7fffffff;
    latency_max = 0;
    send_index = 0;
    sending = 1'b1;
    wait (send_index == num_cases);
    @(posedge clk);
    sending = 1'b0;
    wait (expect_queue.size() == 0);
    repeat (4) @(posedge clk);
  endtask

  initial begin
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    load_cases({outdir, "/qr_cases.txt"});
    build_cordic_cases();
    worst_recon = 0.0;
    worst_x = 0.0;
    checked = 0;
    checked_x = 0;
    cycle = 0;
    sending = 1'b0;
    send_index = 0;
    in_valid = 1'b0;
    out_ready = 1'b1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // full rate, no backpressure
    run_all(0, 0);
    $display("rate: %0.2f cycles per matrix over %0d matrices",
             real'(last_out_cycle - first_out_cycle) / real'(out_count - 1), out_count);
    $display("latency: %0d to %0d cycles from the input handshake to the output handshake",
             latency_min, latency_max);
    if (real'(last_out_cycle - first_out_cycle) / real'(out_count - 1) > 8.0) begin
      $fatal(1, "rate target of 8 cycles per matrix missed");
    end

    // input gaps and output backpressure
    run_all(30, 60);
    $display("backpressure pass: %0d matrices checked", out_count);

    // Reset in mid-traffic with inputs offered throughout and the output
    // buffer full, then none in the last reset cycle and a new input from
    // the first cycle after reset. The output buffer is empty after reset,
    // so the pipeline runs and the input must be taken at the start of the
    // first period.
    valid_gap_percent = 0;
    ready_low_percent = 20;
    send_index = 0;
    sending = 1'b1;
    repeat (500) @(posedge clk);
    ready_low_percent = 100;
    repeat (30) @(posedge clk);
    if (!out_valid) $fatal(1, "output buffer empty before the reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ready_low_percent = 20;
    rst_n <= 1'b1;
    sending = 1'b0;
    @(posedge clk);
    send_index = 0;
    sending = 1'b1;
    wait (send_index == 40);
    if (first_offer_cycle != reset_end_cycle) begin
      $fatal(1, "first input offered in cycle %0d, reset ended in cycle %0d", first_offer_cycle,
             reset_end_cycle);
    end
    if (first_take_index != 0 || first_take_cycle - reset_end_cycle >= QR_PERIOD) begin
      $fatal(1, "input %0d offered in cycle %0d taken in cycle %0d", first_take_index,
             first_offer_cycle, first_take_cycle);
    end
    $display("reset: input offered in the first cycle after reset taken %0d cycles later",
             first_take_cycle - first_offer_cycle);
    sending = 1'b0;
    wait (expect_queue.size() == 0);
    repeat (600) @(posedge clk);
    if (out_valid) $fatal(1, "output after the last expected result");

    // reset entered in the first cycle of a period, with the pipeline running
    ready_low_percent = 0;
    send_index = 0;
    sending = 1'b1;
    repeat (40) @(posedge clk);
    do @(negedge clk); while (!in_ready);
    repeat (QR_PERIOD - 1) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    sending = 1'b0;
    repeat (600) @(posedge clk);
    if (expect_queue.size() != 0 || out_valid) $fatal(1, "output after a reset with no input");

    // cordic cores alone, outputs to both saturation limits
    run_cordic();

    $display(
        "worst R^H R error against A^H A %0.2f LSB, worst relative error of R^-1 Z %g (condition %0.0f)",
        worst_recon, worst_x, worst_x_condition);
    $display("%0d results checked, %0d against numpy.linalg.solve", checked, checked_x);
    $display("TEST PASSED");
    $finish;
  end

endmodule
