module tb_lib_fifo_lane #(
    parameter int KIND = 0,
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter bit [31:0] SEED = 32'h1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  int   i_push_percent,
    input  int   i_pop_percent,
    input  bit   i_full_rate,
    output int   o_held,
    output int   o_transfers
);

  localparam int REGISTERS = 0;
  localparam int RAM = 1;
  localparam int SKID = 2;
  localparam int CAPACITY = (KIND == SKID) ? 2 : DEPTH;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int WARMUP = 8;

  typedef logic [WIDTH-1:0] data_t;

  logic push_valid = 1'b0;
  logic push_ready;
  data_t push_data = '0;
  logic pop_valid;
  logic pop_ready = 1'b0;
  data_t pop_data;
  logic [COUNT_WIDTH-1:0] count;

  data_t expected[$];
  bit in_reset = 1'b1;
  int full_rate_cycles = 0;
  int first_cycle_accepts = 0;
  int refused = 0;
  int transfers = 0;
  int full_rate_checked = 0;
  bit [31:0] random_state = SEED;

  if (KIND == SKID) begin : g_skid
    bnc_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(push_valid),
        .o_ready(push_ready),
        .i_data (push_data),
        .o_valid(pop_valid),
        .i_ready(pop_ready),
        .o_data (pop_data)
    );

    assign count = '0;
  end else begin : g_fifo
    bnc_fifo #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .USE_RAM(KIND == RAM)
    ) u_dut (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data(push_data),
        .o_pop_valid(pop_valid),
        .i_pop_ready(pop_ready),
        .o_pop_data(pop_data),
        .o_count(count)
    );
  end

  function automatic bit [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic data_t random_data();
    return data_t'({next_random(), next_random()});
  endfunction

  function automatic string name();
    return (KIND == SKID) ? "skid" : (KIND == RAM) ? "ram fifo" : "fifo";
  endfunction

  assign o_held = expected.size();
  assign o_transfers = transfers;

  always @(posedge i_clk) begin
    bit push;
    bit pop;

    if (!i_rst_n) begin
      // nothing is taken or offered while in reset
      if (push_ready || pop_valid) begin
        $fatal(1, "%s depth %0d: handshake open in reset", name(), DEPTH);
      end
      expected.delete();
      in_reset <= 1'b1;
      full_rate_cycles <= 0;
    end else begin
      if (in_reset) begin
        if (!push_ready || !push_valid) begin
          $fatal(1, "%s depth %0d: push not taken in the first cycle after reset", name(), DEPTH);
        end
        first_cycle_accepts++;
      end
      in_reset <= 1'b0;

      // flags against the scoreboard
      if (KIND != SKID && count != COUNT_WIDTH'(expected.size())) begin
        $fatal(1, "%s depth %0d: count %0d, scoreboard %0d", name(), DEPTH, count, expected.size());
      end
      if (push_ready != (expected.size() < CAPACITY)) begin
        $fatal(1, "%s depth %0d: ready %b with %0d held", name(), DEPTH, push_ready,
               expected.size());
      end
      if (pop_valid && expected.size() == 0) begin
        $fatal(1, "%s depth %0d: valid while empty", name(), DEPTH);
      end
      if (KIND != RAM && pop_valid != (expected.size() != 0)) begin
        $fatal(1, "%s depth %0d: valid %b with %0d held", name(), DEPTH, pop_valid,
               expected.size());
      end

      // transfers
      push = push_valid && push_ready;
      pop  = pop_valid && pop_ready;
      if (pop) begin
        if (pop_data !== expected[0]) begin
          $fatal(1, "%s depth %0d: popped %h, expected %h", name(), DEPTH, pop_data, expected[0]);
        end
        void'(expected.pop_front());
        transfers++;
      end
      if (push) begin
        expected.push_back(push_data);
      end
      if (push_valid && !push_ready) begin
        refused++;
      end

      // one push and one pop in every cycle at full rate
      if (i_full_rate) begin
        full_rate_cycles <= full_rate_cycles + 1;
        if (full_rate_cycles >= WARMUP) begin
          if (!(push && pop)) begin
            $fatal(1, "%s depth %0d: bubble at full rate", name(), DEPTH);
          end
          full_rate_checked++;
        end
      end else begin
        full_rate_cycles <= 0;
      end
    end

    // drive: hold a refused push, offer one across reset
    if (!i_rst_n || (push_valid && !push_ready)) begin
      push_valid <= 1'b1;
      if (!i_rst_n) begin
        push_data <= random_data();
      end
    end else begin
      push_valid <= (next_random() % 100) < i_push_percent;
      push_data  <= random_data();
    end
    pop_ready <= (next_random() % 100) < i_pop_percent;
  end

  final begin
    $display("%s depth %0d: %0d transfers, %0d full-rate cycles, %0d refused pushes, %0d resets",
             name(), DEPTH, transfers, full_rate_checked, refused, first_cycle_accepts);
  end

endmodule
