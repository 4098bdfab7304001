module bnc_drr_fv
  import bnc_pkg::*;
  import bnc_control_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_start,
    input logic                       i_commit,
    input logic  [NUM_USERS-1:0]      i_candidate,
    input logic  [NUM_USERS-1:0][3:0] i_weight,
    input user_t                      i_tracked
);

  localparam int COUNT_W = 10;
  localparam int PHASE_W = 3;

  typedef logic [COUNT_W-1:0] count_t;

  logic  rst_n;
  logic  busy;
  logic  done;
  logic  granted;
  user_t user;
  logic  commit;

  bnc_drr u_drr (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_start    (i_start),
      .i_commit   (commit),
      .i_candidate(i_candidate),
      .i_weight   (i_weight),
      .o_busy     (busy),
      .o_done     (done),
      .o_granted  (granted),
      .o_user     (user)
  );

  // The proof connects these to the round robin's registers after flattening,
  // because the RTL is read apart from this module.
  logic [NUM_USERS-1:0][DEFICIT_W-1:0] deficit;
  user_t position;
  logic [2:0] stage;
  logic [NUM_USERS-1:0] eligible;
  logic [NUM_USERS-1:0] weighted;
  logic [NUM_USERS-1:0][3:0] taken_weight;
  logic [NUM_USERS-1:0][3:0] rounds;
  logic win_valid;
  user_t win_user;
  user_t win_offset;
  logic [3:0] win_rounds;
  logic held;
  logic [NUM_USERS-1:0][DEFICIT_W-1:0] held_deficit;
  user_t held_position;

`ifndef FORMAL_PROBES
  assign deficit       = u_drr.deficit_r;
  assign position      = u_drr.position_r;
  assign stage         = u_drr.stage_r;
  assign eligible      = u_drr.eligible_r;
  assign weighted      = u_drr.weighted_r;
  assign taken_weight  = u_drr.weight_r;
  assign rounds        = u_drr.rounds_r;
  assign win_valid     = u_drr.win_valid_r;
  assign win_user      = u_drr.win_user_r;
  assign win_offset    = u_drr.win_offset_r;
  assign win_rounds    = u_drr.win_rounds_r;
  assign held          = u_drr.held_r;
  assign held_deficit  = u_drr.held_deficit_r;
  assign held_position = u_drr.held_position_r;
`endif

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  // visits a user needs to reach the pass cost, the smallest k with d + k w >= 16
  function automatic count_t visits(logic [DEFICIT_W-1:0] deficit_value, logic [3:0] weight);
    count_t result;
    result = count_t'(PASS_COST);
    for (int count = PASS_COST; count >= 1; count--) begin
      if (32'(deficit_value) + count * 32'(weight) >= PASS_COST) begin
        result = count_t'(count);
      end
    end
    return result;
  endfunction

  // decisions a continuously eligible user of this weight can lose at most
  function automatic count_t decision_bound(logic [3:0] weight);
    return count_t'(NUM_USERS) * visits('0, weight);
  endfunction

  // decision timing
  logic accepted;
  logic [PHASE_W-1:0] phase_r;

  assign accepted = i_start && !busy;

  // The pass select commits a granted decision at most once, and never in the
  // cycle it starts the next one.
  assign commit   = i_commit && held && !accepted;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[PHASE_W-2:0], accepted};
    end
  end

  // tracked user, waiting while it is a weighted candidate at every decision
  user_t tracked_r;
  logic waiting_r;
  logic [3:0] weight_r;
  count_t lost_r;
  logic tracked_eligible;
  logic tracked_granted;

  assign tracked_eligible = i_candidate[tracked_r] && i_weight[tracked_r] != '0;
  assign tracked_granted  = commit && user == tracked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= i_tracked;
      waiting_r <= 1'b0;
      weight_r  <= '0;
      lost_r    <= '0;
    end else if (accepted) begin
      if (!tracked_eligible) begin
        waiting_r <= 1'b0;
      end else if (!waiting_r || i_weight[tracked_r] != weight_r) begin
        waiting_r <= 1'b1;
        weight_r  <= i_weight[tracked_r];
        lost_r    <= '0;
      end
    end else if (commit && waiting_r) begin
      if (tracked_granted) begin
        waiting_r <= 1'b0;
      end else begin
        lost_r <= lost_r + 1'b1;
      end
    end
  end

  // Each decision the tracked user loses either visits it, which takes at
  // least one visit off what it needs, or moves the position past a winner
  // that lies between the position and the tracked user. Either way the
  // measure below, 16 (visits - 1) plus the distance from the position, falls
  // by one or more per lost decision.
  count_t remaining;
  count_t held_remaining;

  assign remaining = count_t'(PASS_COST) * (visits(
      deficit[tracked_r], weight_r
  ) - 1'b1) + count_t'(user_t'(tracked_r - position));
  assign held_remaining = count_t'(PASS_COST) * (visits(
      held_deficit[tracked_r], weight_r
  ) - 1'b1) + count_t'(user_t'(tracked_r - held_position));

  // properties, in the form the proof takes
  always_comb begin
    if (rst_n) begin
      assert (done == phase_r[PHASE_W-1]);
      assert (busy == (phase_r != '0));
      assert (!(waiting_r && lost_r >= decision_bound(weight_r)));
    end
  end

  // strengthening invariants
  always_comb begin
    if (rst_n) begin
      assert (stage == phase_r);
      assert (!granted || done);
      assert (!granted || held);
      assert (!(waiting_r && !tracked_granted) || lost_r + remaining <= decision_bound(
          weight_r
      ) - 1'b1);
      assert (!waiting_r || weight_r != '0);

      // a decision held for its commit has lowered the measure unless it
      // grants the tracked user
      assert (!(waiting_r && held && user != tracked_r) ||
              lost_r + held_remaining <= decision_bound(
          weight_r
      ) - 2'd2);
      assert (!held || (!stage[0] && !stage[1]));

      // one decision stage at a time
      assert ((stage & (stage - 1'b1)) == '0);

      // the tracked user in the snapshot of a decision in progress
      assert (!((stage[0] || stage[1]) && waiting_r) ||
              (eligible[tracked_r] && weighted[tracked_r] && taken_weight[tracked_r] == weight_r &&
               count_t'(rounds[tracked_r]) + 1'b1 == visits(
          deficit[tracked_r], weight_r
      )));

      // the registered winner reaches the cost no later than the tracked user
      assert (!(stage[1] && waiting_r) || (win_valid &&
              {win_rounds, win_offset} <= {rounds[tracked_r], user_t'(tracked_r - position)}));
      assert (!(stage[1] && win_valid) || win_offset == user_t'(win_user - position));
    end
  end

`ifndef FORMAL_PROBES
  // the same properties as sequences
  assert property (@(posedge i_clk) disable iff (!rst_n)
      accepted |=> busy && !done ##1 busy && !done ##1 busy && done ##1 !busy);

  assert property (@(posedge i_clk) disable iff (!rst_n) waiting_r |-> lost_r < decision_bound(
      weight_r
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      commit && waiting_r && !tracked_granted |=> lost_r == $past(
      lost_r
  ) + 1'b1);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n)
      tracked_granted && waiting_r && lost_r >= count_t'(3));

endmodule
