module tb_lib_ram_macros;

  localparam int LANES = 15;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic [LANES-1:0] done;

  always #1 clk = ~clk;

  // stays in flip-flops
  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(64),
      .WIDTH(39),
      .OUT_REG(1'b0),
      .SEED(32'h101)
  ) u_lane0 (
      .i_clk (clk),
      .o_done(done[0])
  );

  // one fakeram_256x128
  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(256),
      .WIDTH(128),
      .OUT_REG(1'b1),
      .SEED(32'h202)
  ) u_lane1 (
      .i_clk (clk),
      .o_done(done[1])
  );

  // seven fakeram_256x64 banks
  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(1600),
      .WIDTH(40),
      .OUT_REG(1'b0),
      .SEED(32'h303)
  ) u_lane2 (
      .i_clk (clk),
      .o_done(done[2])
  );

  // four fakeram7_64x256 slices
  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(40),
      .WIDTH(1024),
      .OUT_REG(1'b1),
      .SEED(32'h404)
  ) u_lane3 (
      .i_clk (clk),
      .o_done(done[3])
  );

  // three fakeram7_2048x39 slices
  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(2048),
      .WIDTH(96),
      .OUT_REG(1'b0),
      .SEED(32'h505)
  ) u_lane4 (
      .i_clk (clk),
      .o_done(done[4])
  );

  // fakeram7_256x256, seven banks of five
  tb_lib_ram_lane #(
      .TWO_PORT(1'b0),
      .DEPTH(1600),
      .WIDTH(1232),
      .OUT_REG(1'b0),
      .SEED(32'h606)
  ) u_lane5 (
      .i_clk (clk),
      .o_done(done[5])
  );

  // stays in flip-flops
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(24),
      .WIDTH(64),
      .OUT_REG(1'b1),
      .SEED(32'h707)
  ) u_lane6 (
      .i_clk (clk),
      .o_done(done[6])
  );

  // one fakeregfile_128x64
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(128),
      .WIDTH(64),
      .OUT_REG(1'b0),
      .SEED(32'h808)
  ) u_lane7 (
      .i_clk (clk),
      .o_done(done[7])
  );

  // fold 2, thirteen banks
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(3200),
      .WIDTH(32),
      .OUT_REG(1'b0),
      .SEED(32'h909)
  ) u_lane8 (
      .i_clk (clk),
      .o_done(done[8])
  );

  // fold 8, two banks of three
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(2048),
      .WIDTH(17),
      .OUT_REG(1'b1),
      .SEED(32'ha0a)
  ) u_lane9 (
      .i_clk (clk),
      .o_done(done[9])
  );

  // fold 4 in one macro
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(512),
      .WIDTH(9),
      .OUT_REG(1'b0),
      .SEED(32'hb0b)
  ) u_lane10 (
      .i_clk (clk),
      .o_done(done[10])
  );

  // 27 fakeregfile_32x46 slices
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(8),
      .WIDTH(1203),
      .OUT_REG(1'b0),
      .SEED(32'hc0c)
  ) u_lane11 (
      .i_clk (clk),
      .o_done(done[11])
  );

  // four fakeregfile_64x64 slices
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(32),
      .WIDTH(242),
      .OUT_REG(1'b1),
      .SEED(32'hd0d)
  ) u_lane12 (
      .i_clk (clk),
      .o_done(done[12])
  );

  // three fakeregfile_64x64 slices below the size limit
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(20),
      .WIDTH(192),
      .OUT_REG(1'b1),
      .ALWAYS_MACROS(1'b1),
      .SEED(32'he0e)
  ) u_lane13 (
      .i_clk (clk),
      .o_done(done[13])
  );

  // one fakeregfile_64x64 below the size limit, depth not a power of two
  tb_lib_ram_lane #(
      .TWO_PORT(1'b1),
      .DEPTH(33),
      .WIDTH(48),
      .OUT_REG(1'b0),
      .ALWAYS_MACROS(1'b1),
      .SEED(32'hf0f)
  ) u_lane14 (
      .i_clk (clk),
      .o_done(done[14])
  );

  // the small arrays must sit in macros, not in the flop branch
  initial begin
    if (u_lane13.g_two_port.u_dut.g_macros.u_macros.SLICES != 3 ||
        u_lane13.g_two_port.u_dut.g_macros.u_macros.SHAPE != bnc_ram_macro_pkg::REGFILE_64X64) begin
      $fatal(1, "20 x 192 array not tiled with three fakeregfile_64x64 macros");
    end
    if (u_lane14.g_two_port.u_dut.g_macros.u_macros.SLICES != 1 ||
        u_lane14.g_two_port.u_dut.g_macros.u_macros.BANKS != 1 ||
        u_lane14.g_two_port.u_dut.g_macros.u_macros.SHAPE != bnc_ram_macro_pkg::REGFILE_64X64) begin
      $fatal(1, "33 x 48 array not placed in one fakeregfile_64x64 macro");
    end
  end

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
