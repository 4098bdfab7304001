module tb_lib_recip_lzc #(
    parameter int WIDTH = 8
) (
    output bit o_done
);

  localparam int COUNT_WIDTH = $clog2(WIDTH + 1);
  localparam int EXHAUSTIVE_MAX = 16;
  localparam int RANDOM_COUNT = 100_000;

  logic [WIDTH-1:0] value;
  logic [COUNT_WIDTH-1:0] count;
  logic all_zero;
  bit [31:0] random_state = 32'h5eed0000 + WIDTH;

  bnc_lzc #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_value(value),
      .o_count(count),
      .o_all_zero(all_zero)
  );

  function automatic bit [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  task automatic check(input logic [WIDTH-1:0] pattern);
    int expected;

    value = pattern;
    #1;
    expected = WIDTH;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (pattern[bit_index]) begin
        expected = WIDTH - 1 - bit_index;
      end
    end
    if (int'(count) != expected || all_zero != (pattern == '0)) begin
      $fatal(1, "lzc width %0d value %h: count %0d zero %b, expected %0d", WIDTH, pattern, count,
             all_zero, expected);
    end
  endtask

  initial begin
    int checked;

    o_done  = 1'b0;
    checked = 0;
    if (WIDTH <= EXHAUSTIVE_MAX) begin
      for (longint pattern = 0; pattern < (64'd1 << WIDTH); pattern++) begin
        check(WIDTH'(pattern));
        checked++;
      end
    end else begin
      check('0);
      check('1);
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        check(WIDTH'(1) << bit_index);
        check(~(WIDTH'(1) << bit_index));
        check({WIDTH{1'b1}} >> bit_index);
        checked += 3;
      end
      for (int draw = 0; draw < RANDOM_COUNT; draw++) begin
        logic [WIDTH-1:0] pattern;

        for (int word = 0; word < WIDTH; word += 32) begin
          pattern = (pattern << 32) | WIDTH'(next_random());
        end
        check(pattern >> (next_random() % WIDTH));
        checked++;
      end
    end
    $display("lzc width %0d: %0d values checked", WIDTH, checked);
    o_done = 1'b1;
  end

endmodule
