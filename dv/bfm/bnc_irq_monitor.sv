module bnc_irq_monitor (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq_completion,
    input logic i_irq_error,
    input logic i_irq_frame
);

  localparam int unsigned LINES = 3;
  localparam int unsigned COMPLETION = 0;
  localparam int unsigned ERROR = 1;
  localparam int unsigned FRAME = 2;

  typedef struct packed {
    logic [63:0]      cycle;
    logic [LINES-1:0] levels;
  } level_change_t;

  longint unsigned             cycle;
  logic            [LINES-1:0] levels;
  logic            [LINES-1:0] levels_before;
  int unsigned                 rises         [LINES];
  level_change_t               history       [    $];

  assign levels = {i_irq_frame, i_irq_error, i_irq_completion};

  function automatic int unsigned rise_count(input int unsigned line);
    return rises[line];
  endfunction

  function automatic bit level(input int unsigned line);
    return levels_before[line];
  endfunction

  // Level of a line as sampled at a given cycle, from the recorded changes.
  function automatic bit level_at(input int unsigned line, input longint unsigned at_cycle);
    bit value;
    value = 0;
    foreach (history[i]) begin
      if (history[i].cycle > at_cycle) break;
      value = history[i].levels[line];
    end
    return value;
  endfunction

  task automatic wait_rise(input int unsigned line, input longint unsigned timeout,
                           output bit seen);
    int unsigned     start_count;
    longint unsigned deadline;
    start_count = rises[line];
    deadline    = cycle + timeout;
    seen        = 0;
    while (cycle < deadline) begin
      @(posedge i_clk);
      if (rises[line] != start_count) begin
        seen = 1;
        return;
      end
    end
  endtask

  initial begin
    cycle         = 0;
    levels_before = '0;
    foreach (rises[i]) rises[i] = 0;
  end

  // Rises are counted out of reset only. Every change of level is recorded.
  always @(posedge i_clk) begin
    cycle++;
    for (int unsigned line = 0; line < LINES; line++)
    if (i_rst_n && levels[line] && !levels_before[line]) rises[line]++;
    if (levels != levels_before) history.push_back('{cycle: cycle, levels: levels});
    levels_before = levels;
  end

endmodule
