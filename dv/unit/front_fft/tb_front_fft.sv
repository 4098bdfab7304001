module tb_front_fft;
  import bnc_front_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LANES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [LANES-1:0] done;
  int checked[LANES];
  int bounded[LANES];
  int latency[LANES];
  int cycles[LANES];
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no completion after %0d cycles", cycle);
  end

  tb_front_fft_lane #(
      .INDEX      (0),
      .LOG2_MAX   (FFT_LOG2_MAX),
      .IN_W       (INGRESS_IN_W),
      .GROW       (INGRESS_GROW),
      .SCALE      (INGRESS_SCALE),
      .FINAL_SHIFT(INGRESS_FRAC)
  ) u_ingress (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .o_done   (done[0]),
      .o_checked(checked[0]),
      .o_bounded(bounded[0]),
      .o_latency(latency[0]),
      .o_cycles (cycles[0])
  );

  tb_front_fft_lane #(
      .INDEX   (1),
      .LOG2_MAX(FFT_LOG2_MAX),
      .IN_W    (TAP_W),
      .GROW    ('0),
      .SCALE   ('1)
  ) u_inverse (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .o_done   (done[1]),
      .o_checked(checked[1]),
      .o_bounded(bounded[1]),
      .o_latency(latency[1]),
      .o_cycles (cycles[1])
  );

  tb_front_fft_lane #(
      .INDEX   (2),
      .LOG2_MAX(LAYER_LOG2_MAX),
      .IN_W    (LAYER_DATA_W),
      .GROW    ('0),
      .SCALE   ('0)
  ) u_layer (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .o_done   (done[2]),
      .o_checked(checked[2]),
      .o_bounded(bounded[2]),
      .o_latency(latency[2]),
      .o_cycles (cycles[2])
  );

  // the estimator lane transforms: 1024 and 256 points from the 11-stage structure
  tb_front_fft_lane #(
      .INDEX   (3),
      .LOG2_MAX(FFT_LOG2_MAX),
      .SKIP    (1),
      .IN_W    (TAP_W),
      .GROW    ('0),
      .SCALE   ('1)
  ) u_block (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .o_done   (done[3]),
      .o_checked(checked[3]),
      .o_bounded(bounded[3]),
      .o_latency(latency[3]),
      .o_cycles (cycles[3])
  );

  tb_front_fft_lane #(
      .INDEX   (4),
      .LOG2_MAX(FFT_LOG2_MAX),
      .SKIP    (3),
      .IN_W    (LAYER_DATA_W),
      .GROW    ('0),
      .SCALE   ('0)
  ) u_quarter (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .o_done   (done[4]),
      .o_checked(checked[4]),
      .o_bounded(bounded[4]),
      .o_latency(latency[4]),
      .o_cycles (cycles[4])
  );

  initial begin
    // first run, cut by a reset in mid-traffic
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (6000) @(posedge clk);
    if (checked[2] == 0) $fatal(1, "no output before the reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);

    // second run starts in the first cycle after reset, every output checked from the first
    rst_n <= 1'b1;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    wait (&done);
    repeat (10) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      $display(
          "transform %0d: %0d outputs bit-exact, %0d within the bound, latency %0d cycles, %0d cycles in all",
          lane, checked[lane], bounded[lane], latency[lane], cycles[lane]);
    end
    $display("latency from the package: %0d, %0d, %0d and %0d", fft_latency(FFT_LOG2_MAX),
             fft_latency(LAYER_LOG2_MAX), fft_latency(FFT_LOG2_MAX, 1), fft_latency(FFT_LOG2_MAX, 3
             ));
    $display("TEST PASSED");
    $finish;
  end

endmodule
