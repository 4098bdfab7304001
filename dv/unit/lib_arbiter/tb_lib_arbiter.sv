module tb_lib_arbiter;

  localparam int LANES = 4;
  localparam int CYCLES = 40_000;
  localparam int SATURATE_START = 20_000;
  localparam int SATURATE_END = 22_000;
  localparam int MIN_GRANTS = 10_000;
  localparam int RESET_TABLE[3] = '{5_000, 12_000, 30_000};
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit saturate = 1'b0;
  int cycle = 0;
  int grants[LANES];

  always #1 clk = ~clk;

  tb_lib_arbiter_lane #(
      .N(2),
      .SEED(32'h2)
  ) u_two (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_saturate(saturate),
      .o_grants(grants[0])
  );

  tb_lib_arbiter_lane #(
      .N(5),
      .SEED(32'h5)
  ) u_five (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_saturate(saturate),
      .o_grants(grants[1])
  );

  tb_lib_arbiter_lane #(
      .N(8),
      .SEED(32'h8)
  ) u_eight (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_saturate(saturate),
      .o_grants(grants[2])
  );

  tb_lib_arbiter_lane #(
      .N(16),
      .SEED(32'h10)
  ) u_sixteen (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_saturate(saturate),
      .o_grants(grants[3])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // reset at the start and for two cycles at each mid-traffic point
    rst_n <= cycle >= 4;
    foreach (RESET_TABLE[index]) begin
      if (cycle + 1 >= RESET_TABLE[index] && cycle + 1 <= RESET_TABLE[index] + 1) begin
        rst_n <= 1'b0;
      end
    end
    saturate <= cycle + 1 inside {[SATURATE_START : SATURATE_END - 1]};

    if (cycle == CYCLES) begin
      foreach (grants[lane]) begin
        if (grants[lane] < MIN_GRANTS) begin
          $fatal(1, "lane %0d made only %0d grants", lane, grants[lane]);
        end
      end
      $display("TEST PASSED");
      $finish;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
