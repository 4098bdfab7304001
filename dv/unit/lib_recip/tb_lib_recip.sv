module tb_lib_recip;

  localparam int IN_WIDTH = 24;
  localparam int OUT_WIDTH = 18;
  localparam int SHIFT_WIDTH = $clog2(IN_WIDTH + OUT_WIDTH);
  localparam int LATENCY = 5;
  localparam int BOUND_LOG2 = 17;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RESET_AT = 200_000;
  localparam int BURST_START = 1_000;
  localparam int BURST_END = 50_000;
  localparam int LZC_LANES = 6;
  localparam int LZC_WIDTHS[LZC_LANES] = '{1, 5, 8, 16, 24, 37};

  typedef struct {
    logic [IN_WIDTH-1:0]  value;
    logic [OUT_WIDTH-1:0] mantissa;
    int                   shift;
    bit                   zero;
  } vector_t;

  typedef struct {
    vector_t vector;
    int      issued;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic [IN_WIDTH-1:0] value = '0;
  logic out_valid;
  logic [OUT_WIDTH-1:0] mantissa;
  logic [SHIFT_WIDTH-1:0] shift;
  logic zero;

  vector_t vectors[];
  pending_t pending[$];
  int cycle = 0;
  int next_vector = 0;
  int checked = 0;
  int dropped = 0;
  logic [LZC_LANES-1:0] lzc_done;
  bit [31:0] random_state = 32'h1d2c3b4a;

  always #1 clk = ~clk;

  bnc_recip #(
      .IN_WIDTH (IN_WIDTH),
      .OUT_WIDTH(OUT_WIDTH)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_value(value),
      .o_valid(out_valid),
      .o_mantissa(mantissa),
      .o_shift(shift),
      .o_zero(zero)
  );

  for (genvar lane = 0; lane < LZC_LANES; lane++) begin : g_lzc
    tb_lib_recip_lzc #(.WIDTH(LZC_WIDTHS[lane])) u_lzc (.o_done(lzc_done[lane]));
  end

  function automatic bit [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  // load vectors
  initial begin
    string outdir;
    int file;
    int count;
    int fields;

    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    file = $fopen({outdir, "/recip_vectors.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open recip_vectors.txt");
    end
    fields  = $fscanf(file, "%d", count);
    vectors = new[count];
    foreach (vectors[index]) begin
      fields = $fscanf(
          file,
          "%h %h %d %d",
          vectors[index].value,
          vectors[index].mantissa,
          vectors[index].shift,
          vectors[index].zero
      );
      if (fields != 4) begin
        $fatal(1, "bad vector line %0d", index);
      end
    end
    $fclose(file);
  end

  // relative error against exact 1/x
  function automatic void check_bound(input logic [IN_WIDTH-1:0] x, input logic [OUT_WIDTH-1:0] m,
                                      input int s);
    longint unsigned product;
    longint unsigned power;
    longint unsigned error;

    product = longint'(m) * longint'(x);
    power   = 64'd1 << s;
    error   = (product > power) ? product - power : power - product;
    if ((error << BOUND_LOG2) >= power) begin
      $fatal(1, "x %0d: %0d * 2^-%0d misses 1/x by more than 2^-%0d", x, m, s, BOUND_LOG2);
    end
  endfunction

  always @(posedge clk) begin
    pending_t head;

    cycle <= cycle + 1;

    // outputs
    if (!rst_n) begin
      dropped += pending.size();
      pending.delete();
    end else if (out_valid) begin
      if (pending.size() == 0) begin
        $fatal(1, "result without an input at cycle %0d", cycle);
      end
      head = pending.pop_front();
      if (cycle != head.issued + LATENCY) begin
        $fatal(1, "latency %0d for x %0d", cycle - head.issued, head.vector.value);
      end
      if (mantissa !== head.vector.mantissa || shift !== SHIFT_WIDTH'(head.vector.shift) ||
          zero !== head.vector.zero) begin
        $fatal(1, "x %h: got %h %0d %b, model %h %0d %b", head.vector.value, mantissa, shift, zero,
               head.vector.mantissa, head.vector.shift, head.vector.zero);
      end
      if (!zero) begin
        check_bound(head.vector.value, mantissa, int'(shift));
      end
      checked++;
    end
    if (rst_n && pending.size() != 0 && cycle > pending[0].issued + LATENCY) begin
      $fatal(1, "result for x %0d missing", pending[0].vector.value);
    end

    // inputs
    if (valid && rst_n) begin
      pending.push_back('{vector: vectors[next_vector-1], issued: cycle});
    end else if (valid) begin
      dropped++;
    end

    // reset at the start and once in mid-stream, with inputs running through it
    if (cycle == 4 || cycle == RESET_AT) begin
      rst_n <= 1'b1;
    end else if (cycle == RESET_AT - 3) begin
      rst_n <= 1'b0;
    end

    // the first vectors (0, 1 and the maximum) go in from the first cycle after reset
    if (next_vector < vectors.size() && cycle >= 4 && (cycle == 4 ||
        cycle inside {[BURST_START:BURST_END]} || cycle inside {[RESET_AT-8:RESET_AT+2]} ||
        (next_random() % 8) != 0)) begin
      valid <= 1'b1;
      value <= vectors[next_vector].value;
      next_vector <= next_vector + 1;
    end else begin
      valid <= 1'b0;
      value <= IN_WIDTH'(next_random());
    end

    if (next_vector == vectors.size() && pending.size() == 0 && !valid && &lzc_done) begin
      $display("recip: %0d results checked, %0d dropped by reset", checked, dropped);
      if (checked + dropped != vectors.size() || dropped == 0 || dropped > 16) begin
        $fatal(1, "expected %0d results", vectors.size());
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
