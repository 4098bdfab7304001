module bnc_watchdog #(
    parameter longint unsigned LIMIT = 100000
) (
    input logic i_clk,
    input logic i_kick
);

  longint unsigned cycle;
  longint unsigned idle_cycles;
  longint unsigned limit;
  longint unsigned max_cycles;
  bit              kick_pending;

  task automatic kick();
    kick_pending = 1;
  endtask

  task automatic set_limit(input longint unsigned cycles);
    limit = cycles;
  endtask

  // +max_cycles=<n> ends the run after n cycles whatever the progress
  initial begin
    cycle        = 0;
    idle_cycles  = 0;
    limit        = LIMIT;
    kick_pending = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
  end

  always @(posedge i_clk) begin
    cycle++;
    if (i_kick || kick_pending) idle_cycles = 0;
    else idle_cycles++;
    kick_pending = 0;
    if (limit != 0 && idle_cycles >= limit)
      $fatal(1, "%m: no progress for %0d cycles, stopped at cycle %0d", idle_cycles, cycle);
    if (max_cycles != 0 && cycle >= max_cycles)
      $fatal(1, "%m: cycle limit %0d reached", max_cycles);
  end

endmodule
