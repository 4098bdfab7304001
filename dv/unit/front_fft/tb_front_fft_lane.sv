module tb_front_fft_lane #(
    parameter int INDEX = 0,
    parameter int LOG2_MAX = 11,
    parameter int SKIP = 0,
    parameter int IN_W = 20,
    parameter logic [LOG2_MAX-1:0] GROW = '0,
    parameter logic [LOG2_MAX-1:0] SCALE = '1,
    parameter int FINAL_SHIFT = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output logic o_done,
    output int   o_checked,
    output int   o_bounded,
    output int   o_latency,
    output int   o_cycles
);

  localparam int OUT_W = IN_W + bnc_front_pkg::count_ones(32'(GROW));

  typedef struct {
    bit valid;
    bit first;
    longint re;
    longint im;
  } in_t;

  typedef struct {
    int log2_points;
    longint re;
    longint im;
    longint exact_re;
    longint exact_im;
    longint allowed;
  } out_t;

  in_t stimulus[$];
  out_t expected[$];
  string outdir;
  int next_in;
  int next_out;
  bit running;
  int start_cycle;
  int first_out_cycle;
  int cycle;

  logic fft_valid;
  logic fft_first;
  logic signed [IN_W-1:0] fft_re;
  logic signed [IN_W-1:0] fft_im;
  logic out_valid;
  logic out_first;
  logic signed [OUT_W-1:0] out_re;
  logic signed [OUT_W-1:0] out_im;

  bnc_fft #(
      .LOG2_MAX(LOG2_MAX),
      .SKIP    (SKIP),
      .IN_W    (IN_W),
      .GROW    (GROW),
      .SCALE   (SCALE)
  ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fft_valid),
      .i_first(fft_first),
      .i_re   (fft_re),
      .i_im   (fft_im),
      .o_valid(out_valid),
      .o_first(out_first),
      .o_re   (out_re),
      .o_im   (out_im)
  );

  initial begin
    int file;
    int count;
    in_t entry;
    out_t result;
    int v;
    int f;
    longint a;
    longint b;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir not given");
    file = $fopen($sformatf("%s/fft%0d_in.txt", outdir, INDEX), "r");
    if (file == 0) $fatal(1, "cannot open stimulus %0d", INDEX);
    while (!$feof(
        file
    )) begin
      count = $fscanf(file, "%d %d %d %d\n", v, f, a, b);
      if (count != 4) break;
      entry.valid = v != 0;
      entry.first = f != 0;
      entry.re = a;
      entry.im = b;
      stimulus.push_back(entry);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/fft%0d_out.txt", outdir, INDEX), "r");
    if (file == 0) $fatal(1, "cannot open expected %0d", INDEX);
    while (!$feof(
        file
    )) begin
      count = $fscanf(
          file,
          "%d %d %d %d %d %d\n",
          result.log2_points,
          result.re,
          result.im,
          result.exact_re,
          result.exact_im,
          result.allowed
      );
      if (count != 6) break;
      expected.push_back(result);
    end
    $fclose(file);
    if (stimulus.size() == 0 || expected.size() == 0)
      $fatal(1, "empty vectors for lane %0d", INDEX);
  end

  // drive
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running   <= 1'b0;
      next_in   <= 0;
      fft_valid <= 1'b0;
      fft_first <= 1'b0;
    end else begin
      fft_valid <= 1'b0;
      fft_first <= 1'b0;
      if (i_start || running) begin
        running <= 1'b1;
        if (next_in < stimulus.size()) begin
          fft_valid <= stimulus[next_in].valid;
          fft_first <= stimulus[next_in].first;
          fft_re <= IN_W'(stimulus[next_in].re);
          fft_im <= IN_W'(stimulus[next_in].im);
          next_in <= next_in + 1;
        end
      end
    end
  end

  // check every output against the model, and the bound against the exact transform
  always_ff @(posedge i_clk) begin
    longint final_re;
    longint final_im;
    longint limit;
    if (!i_rst_n) begin
      next_out <= 0;
      o_checked <= 0;
      o_bounded <= 0;
      cycle <= 0;
      start_cycle <= -1;
      first_out_cycle <= -1;
    end else begin
      cycle <= cycle + 1;
      if (fft_valid && start_cycle < 0) start_cycle <= cycle;
      if (out_valid) begin
        if (next_out >= expected.size()) $fatal(1, "lane %0d: unexpected output", INDEX);
        if (first_out_cycle < 0) first_out_cycle <= cycle;
        if (longint'(out_re) != expected[next_out].re || longint'(out_im) != expected[next_out].im) begin
          $fatal(1, "lane %0d output %0d: got (%0d, %0d) expected (%0d, %0d)", INDEX, next_out,
                 out_re, out_im, expected[next_out].re, expected[next_out].im);
        end
        final_re = longint'(out_re);
        final_im = longint'(out_im);
        if (FINAL_SHIFT > 0) begin
          limit = 32767;
          final_re = (final_re + (longint'(1) << (FINAL_SHIFT - 1))) >>> FINAL_SHIFT;
          final_im = (final_im + (longint'(1) << (FINAL_SHIFT - 1))) >>> FINAL_SHIFT;
          if (final_re > limit) final_re = limit;
          if (final_re < -limit - 1) final_re = -limit - 1;
          if (final_im > limit) final_im = limit;
          if (final_im < -limit - 1) final_im = -limit - 1;
        end
        if (expected[next_out].allowed >= 0) begin
          if (final_re * 16 - expected[next_out].exact_re > expected[next_out].allowed ||
              expected[next_out].exact_re - final_re * 16 > expected[next_out].allowed ||
              final_im * 16 - expected[next_out].exact_im > expected[next_out].allowed ||
              expected[next_out].exact_im - final_im * 16 > expected[next_out].allowed) begin
            $fatal(1,
                   "lane %0d output %0d: (%0d, %0d) outside the bound of the exact (%0d, %0d)/16",
                   INDEX, next_out, final_re, final_im, expected[next_out].exact_re,
                   expected[next_out].exact_im);
          end
          o_bounded <= o_bounded + 1;
        end
        next_out  <= next_out + 1;
        o_checked <= o_checked + 1;
      end
    end
  end

  // a block leaves with its first flag on position 0
  function automatic int block_start(input int index);
    int position;
    position = 0;
    while (position + (1 << expected[position].log2_points) <= index) begin
      position += 1 << expected[position].log2_points;
    end
    return position;
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid |-> out_first == (next_out == block_start(
      next_out
  )));

  assign o_done = running && next_in >= stimulus.size() && next_out >= expected.size();
  assign o_latency = first_out_cycle - start_cycle;
  assign o_cycles = cycle - start_cycle;

endmodule
