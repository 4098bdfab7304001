module tb_lib_fifo;

  localparam int LANES = 6;
  localparam int PHASES = 8;
  localparam int RESETS = 4;
  localparam int MIN_TRANSFERS = 5_000;
  localparam int WATCHDOG_CYCLES = 100_000;

  // length, push percent, pop percent, full rate
  localparam int PHASE_TABLE[PHASES][4] = '{
      '{3000, 50, 50, 0},
      '{2000, 100, 100, 1},
      '{3000, 95, 30, 0},
      '{3000, 30, 95, 0},
      '{3000, 80, 80, 0},
      '{2000, 100, 100, 1},
      '{3000, 100, 60, 0},
      '{3000, 60, 100, 0}
  };

  // first cycle in reset, cycles in reset
  localparam int RESET_TABLE[RESETS][2] = '{'{1500, 1}, '{6500, 3}, '{9500, 2}, '{17500, 1}};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int push_percent = 0;
  int pop_percent = 0;
  bit full_rate = 1'b0;
  int held[LANES];
  int transfers[LANES];
  int cycle = 0;
  int phase = 0;
  int phase_cycle = 0;
  bit draining = 1'b0;

  always #1 clk = ~clk;

  tb_lib_fifo_lane #(
      .KIND (0),
      .DEPTH(5),
      .WIDTH(16),
      .SEED (32'ha1)
  ) u_fifo (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_percent(push_percent),
      .i_pop_percent(pop_percent),
      .i_full_rate(full_rate),
      .o_held(held[0]),
      .o_transfers(transfers[0])
  );

  tb_lib_fifo_lane #(
      .KIND (0),
      .DEPTH(2),
      .WIDTH(8),
      .SEED (32'hb2)
  ) u_fifo_shallow (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_percent(push_percent),
      .i_pop_percent(pop_percent),
      .i_full_rate(full_rate),
      .o_held(held[1]),
      .o_transfers(transfers[1])
  );

  tb_lib_fifo_lane #(
      .KIND (1),
      .DEPTH(16),
      .WIDTH(39),
      .SEED (32'hc3)
  ) u_ram_fifo (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_percent(push_percent),
      .i_pop_percent(pop_percent),
      .i_full_rate(full_rate),
      .o_held(held[2]),
      .o_transfers(transfers[2])
  );

  tb_lib_fifo_lane #(
      .KIND (1),
      .DEPTH(6),
      .WIDTH(20),
      .SEED (32'hd4)
  ) u_ram_fifo_odd (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_percent(push_percent),
      .i_pop_percent(pop_percent),
      .i_full_rate(full_rate),
      .o_held(held[3]),
      .o_transfers(transfers[3])
  );

  tb_lib_fifo_lane #(
      .KIND (1),
      .DEPTH(4),
      .WIDTH(32),
      .SEED (32'he5)
  ) u_ram_fifo_small (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_percent(push_percent),
      .i_pop_percent(pop_percent),
      .i_full_rate(full_rate),
      .o_held(held[4]),
      .o_transfers(transfers[4])
  );

  tb_lib_fifo_lane #(
      .KIND (2),
      .DEPTH(2),
      .WIDTH(24),
      .SEED (32'hf6)
  ) u_skid (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_percent(push_percent),
      .i_pop_percent(pop_percent),
      .i_full_rate(full_rate),
      .o_held(held[5]),
      .o_transfers(transfers[5])
  );

  always @(posedge clk) begin
    bit idle;

    cycle <= cycle + 1;

    // reset at the start and in mid-traffic
    rst_n <= cycle >= 4;
    for (int index = 0; index < RESETS; index++) begin
      if (cycle + 1 >= RESET_TABLE[index][0] &&
          cycle + 1 < RESET_TABLE[index][0] + RESET_TABLE[index][1]) begin
        rst_n <= 1'b0;
      end
    end

    // traffic phases, then drain
    if (phase < PHASES) begin
      push_percent <= PHASE_TABLE[phase][1];
      pop_percent <= PHASE_TABLE[phase][2];
      full_rate <= PHASE_TABLE[phase][3] != 0 && rst_n;
      if (phase_cycle + 1 == PHASE_TABLE[phase][0]) begin
        phase <= phase + 1;
        phase_cycle <= 0;
      end else begin
        phase_cycle <= phase_cycle + 1;
      end
    end else begin
      push_percent <= 0;
      pop_percent <= 100;
      full_rate <= 1'b0;
      draining <= 1'b1;
    end

    idle = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      idle &= held[lane] == 0;
    end
    if (draining && idle && rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (transfers[lane] < MIN_TRANSFERS) begin
          $fatal(1, "lane %0d made only %0d transfers", lane, transfers[lane]);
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
