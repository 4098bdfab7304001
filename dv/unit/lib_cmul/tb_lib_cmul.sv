module tb_lib_cmul;

  localparam int LANES = 4;
  localparam int RESET_AT = 3_000;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  string outdir;
  logic [LANES-1:0] done;

  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
  end

  tb_lib_cmul_lane #(
      .A_WIDTH(18),
      .B_WIDTH(18),
      .OUT_WIDTH(18),
      .SHIFT(17),
      .INDEX(0),
      .SEED(32'h101)
  ) u_default (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_outdir(outdir),
      .o_done(done[0])
  );

  tb_lib_cmul_lane #(
      .A_WIDTH(16),
      .B_WIDTH(24),
      .OUT_WIDTH(20),
      .SHIFT(14),
      .INDEX(1),
      .SEED(32'h202)
  ) u_mixed (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_outdir(outdir),
      .o_done(done[1])
  );

  tb_lib_cmul_lane #(
      .A_WIDTH(10),
      .B_WIDTH(8),
      .OUT_WIDTH(8),
      .SHIFT(0),
      .INDEX(2),
      .SEED(32'h303)
  ) u_no_shift (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_outdir(outdir),
      .o_done(done[2])
  );

  tb_lib_cmul_lane #(
      .A_WIDTH(24),
      .B_WIDTH(24),
      .OUT_WIDTH(24),
      .SHIFT(23),
      .INDEX(3),
      .SEED(32'h404)
  ) u_wide (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_outdir(outdir),
      .o_done(done[3])
  );

  // reset at the start and for two cycles in mid-stream
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= cycle >= 4 && !(cycle + 1 inside {RESET_AT, RESET_AT + 1});
    if (&done) begin
      $display("TEST PASSED");
      $finish;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
