module tb_lib_ram;

  localparam int LANES = 6;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic [LANES-1:0] done;

  always #1 clk = ~clk;

  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(64),
      .WIDTH(39),
      .OUT_REG(1'b0),
      .SEED(32'h11)
  ) u_one_port (
      .i_clk (clk),
      .o_done(done[0])
  );

  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(40),
      .WIDTH(8),
      .OUT_REG(1'b1),
      .SEED(32'h22)
  ) u_one_port_registered (
      .i_clk (clk),
      .o_done(done[1])
  );

  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(256),
      .WIDTH(128),
      .OUT_REG(1'b1),
      .SEED(32'h33)
  ) u_one_port_wide (
      .i_clk (clk),
      .o_done(done[2])
  );

  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(32),
      .WIDTH(46),
      .OUT_REG(1'b0),
      .SEED(32'h44)
  ) u_two_port (
      .i_clk (clk),
      .o_done(done[3])
  );

  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(24),
      .WIDTH(64),
      .OUT_REG(1'b1),
      .SEED(32'h55)
  ) u_two_port_registered (
      .i_clk (clk),
      .o_done(done[4])
  );

  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(128),
      .WIDTH(64),
      .OUT_REG(1'b0),
      .SEED(32'h66)
  ) u_two_port_deep (
      .i_clk (clk),
      .o_done(done[5])
  );

  always @(posedge clk) begin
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
