module tb_detect_demap;
  import bnc_pkg::*;
  import bnc_detect_pkg::*;

  localparam int BEATS = 6000;
  localparam int RATE_BEATS = 1000;
  localparam int RESET_BEAT = 3500;
  localparam int RESET_CYCLES = 4;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int LANE_W = $bits(det_lane_t);
  localparam int LLR_LANE_W = $bits(llr_lane_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  det_beat_t in_data;
  logic out_valid;
  logic out_ready = 1'b0;
  llr_beat_t out_data;

  logic [LANE_W-1:0] stimulus[2*BEATS];
  logic [LLR_LANE_W-1:0] expected[2*BEATS];

  string outdir;
  int cycle = 0;
  int next_beat = 0;
  int queue[$];
  int compared = 0;
  int lost = 0;
  int first_accept_cycle = -1;
  int first_output_cycle = -1;
  int rate_last_cycle = 0;
  int reset_left = 0;
  bit reset_done = 1'b0;
  bit first_after_reset = 1'b0;
  bit checked_first_after_reset = 1'b0;
  bit drain = 1'b0;
  bit finished = 1'b0;
  int end_cycle = 0;

  always #1 clk = ~clk;

  // The demapper registers its reset once, so it is in reset from the cycle after rst_n falls to
  // the cycle after it rises.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  bnc_demapper u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    $readmemh({outdir, "/demap_in.hex"}, stimulus);
    $readmemh({outdir, "/demap_out.hex"}, expected);
    void'($urandom(32'd4711));
  end

  function automatic det_beat_t beat_of(int index);
    det_beat_t beat;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      beat[lane] = stimulus[2*index+lane];
    end
    return beat;
  endfunction

  // sample the handshakes of the cycle that ends, then drive the next one
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d beats sent, %0d compared", next_beat, compared);
    end

    if (!unit_rst_n && (in_ready || out_valid)) begin
      $fatal(1, "handshake active during reset at cycle %0d", cycle);
    end

    // beats still inside when the demapper enters reset are lost
    if (!unit_rst_n) begin
      lost = lost + queue.size();
      queue.delete();
    end

    if (unit_rst_n && first_after_reset && !checked_first_after_reset) begin
      if (!(in_valid && in_ready)) begin
        $fatal(1, "beat in the first cycle after reset was not accepted");
      end
      checked_first_after_reset = 1'b1;
    end

    if (unit_rst_n && in_valid && in_ready) begin
      queue.push_back(next_beat);
      if (first_accept_cycle < 0) first_accept_cycle = cycle;
      if (next_beat == RATE_BEATS - 1) rate_last_cycle = cycle;
      next_beat = next_beat + 1;
    end

    if (unit_rst_n && out_valid && out_ready) begin
      int index;
      if (queue.size() == 0) begin
        $fatal(1, "output beat with nothing accepted at cycle %0d", cycle);
      end
      index = queue.pop_front();
      if (first_output_cycle < 0) first_output_cycle = cycle;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (out_data[lane] !== expected[2*index+lane]) begin
          $display("beat %0d lane %0d: got %h expected %h", index, lane, out_data[lane],
                   expected[2*index+lane]);
          $display("  input %h", stimulus[2*index+lane]);
          $fatal(1, "LLR mismatch");
        end
      end
      compared = compared + 1;
    end

    // reset at start and once in mid-traffic, where in-flight beats are lost
    if (cycle == 5) begin
      rst_n <= 1'b1;
    end else if (reset_left > 0) begin
      reset_left = reset_left - 1;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        first_after_reset = 1'b1;
      end
    end else if (!reset_done && next_beat >= RESET_BEAT && rst_n) begin
      reset_done = 1'b1;
      reset_left = RESET_CYCLES;
      rst_n <= 1'b0;
    end

    if (next_beat < RATE_BEATS) begin
      in_valid  <= next_beat < BEATS;
      out_ready <= 1'b1;
    end else begin
      in_valid <= next_beat < BEATS && (first_after_reset && !checked_first_after_reset ||
                                        ($urandom % 10) < 7);
      out_ready <= drain || ($urandom % 10) < 6;
    end
    if (next_beat < BEATS) begin
      in_data <= beat_of(next_beat);
    end

    if (next_beat == BEATS && !drain) begin
      drain = 1'b1;
    end
    if (drain && queue.size() == 0 && !finished) begin
      finished  = 1'b1;
      end_cycle = cycle;
    end
    if (finished && cycle == end_cycle + 20) begin
      if (compared + lost != BEATS || !checked_first_after_reset || lost == 0) begin
        $fatal(1, "compared %0d, lost in reset %0d, of %0d", compared, lost, BEATS);
      end
      $display("demapper: %0d beats compared bit for bit, %0d dropped by the mid-traffic reset",
               compared, lost);
      $display("demapper: latency %0d cycles from acceptance to o_valid",
               first_output_cycle - first_accept_cycle);
      $display("demapper: %0d beats in %0d cycles with no backpressure (%.3f beats per cycle)",
               RATE_BEATS, rate_last_cycle - first_accept_cycle + 1,
               real'(RATE_BEATS) / real'(rate_last_cycle - first_accept_cycle + 1));
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
