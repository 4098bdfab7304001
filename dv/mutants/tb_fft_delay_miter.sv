module tb_fft_delay_miter #(
    parameter int WIDTH = 44
);

  localparam int DEPTH = 64;
  localparam int TAG_W = 2;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  logic [TAG_W-1:0] tag;
  logic [WIDTH-1:0] data;
  int seed;
  int resets;
  int valid_outputs;

  always #1 clk = !clk;

  bnc_fft_delay_miter #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .TAG_W(TAG_W)
  ) u_miter (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_tag  (tag),
      .i_data (data)
  );

  // random inputs, with a short reset now and then after the first
  task automatic drive(int step);
    rst_n = step != 0 && ($urandom % 2000) != 0;
    tag = TAG_W'($urandom);
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      data[bit_index] = 1'($urandom);
    end
    if (!rst_n) begin
      resets++;
    end
  endtask

  always @(posedge clk) begin
    if (u_miter.started_r && u_miter.product_tag[TAG_W-1]) begin
      valid_outputs++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    resets = 0;
    valid_outputs = 0;
    drive(0);
    for (int step = 1; step < CYCLES; step++) begin
      @(negedge clk);
      drive(step);
    end
    $display("%0d resets, %0d valid outputs", resets, valid_outputs);
    if (resets < 2 || valid_outputs == 0) begin
      $fatal(1, "a property was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
