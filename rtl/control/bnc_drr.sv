module bnc_drr
  import bnc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_commit,
    input  logic  [NUM_USERS-1:0]      i_candidate,
    input  logic  [NUM_USERS-1:0][3:0] i_weight,
    output logic                       o_busy,
    output logic                       o_done,
    output logic                       o_granted,
    output user_t                      o_user
);

  import bnc_control_pkg::*;

  localparam int VISITS_W = 5;
  localparam int KEY_W = 4 + USER_W;

  typedef logic [DEFICIT_W-1:0] deficit_t;

  // visits an eligible user needs to reach the pass cost, ceil((16 - deficit) / weight)
  function automatic logic [VISITS_W-1:0] visits_needed(deficit_t deficit, logic [3:0] weight);
    logic [VISITS_W-1:0] visits;
    visits = VISITS_W'(PASS_COST);
    for (int count = PASS_COST; count >= 1; count--) begin
      if (weight != '0 && 32'(deficit) + count * 32'(weight) >= PASS_COST) begin
        visits = VISITS_W'(count);
      end
    end
    return visits;
  endfunction

  typedef logic [VISITS_W-1:0] visits_table_t[2**(DEFICIT_W+4)];

  function automatic visits_table_t visits_table();
    visits_table_t table_values;
    for (int index = 0; index < 2 ** (DEFICIT_W + 4); index++) begin
      table_values[index] = visits_needed(deficit_t'(index >> 4), 4'(index));
    end
    return table_values;
  endfunction

  localparam visits_table_t VISITS = visits_table();

  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] key;
    user_t            user;
  } key_t;

  function automatic key_t lower(key_t first, key_t second);
    if (!first.valid) return second;
    if (!second.valid) return first;
    return second.key < first.key ? second : first;
  endfunction

  deficit_t [NUM_USERS-1:0] deficit_r;
  user_t position_r;
  logic [2:0] stage_r;

  // stage 1, visits needed and the snapshot of the eligible set
  logic [NUM_USERS-1:0] eligible_r;
  logic [NUM_USERS-1:0] weighted_r;
  logic [NUM_USERS-1:0][3:0] weight_r;
  logic [NUM_USERS-1:0][3:0] rounds_r;

  // stage 2, first user in visit order to reach the cost
  key_t [NUM_USERS/4-1:0] quarter;
  key_t winner;
  logic win_valid_r;
  user_t win_user_r;
  user_t win_offset_r;
  logic [3:0] win_rounds_r;

  // stage 3, deficits of every visited user, held until the pass is granted
  logic granted_r;
  user_t granted_user_r;
  logic held_r;
  deficit_t [NUM_USERS-1:0] held_deficit_r;
  user_t held_position_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[1:0], i_start && stage_r == '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && stage_r == '0) begin
      eligible_r <= i_candidate;
      weight_r   <= i_weight;
      for (int user = 0; user < NUM_USERS; user++) begin
        weighted_r[user] <= i_candidate[user] && i_weight[user] != '0;
        rounds_r[user]   <= 4'(VISITS[{deficit_r[user], i_weight[user]}] - 1'b1);
      end
    end
  end

  // Keys order users by the round in which they reach the cost and then by
  // their distance from the visit position, so the smallest key wins.
  always_comb begin
    key_t [NUM_USERS-1:0] keys;
    for (int user = 0; user < NUM_USERS; user++) begin
      keys[user].valid = weighted_r[user];
      keys[user].key   = {rounds_r[user], user_t'(user_t'(user) - position_r)};
      keys[user].user  = user_t'(user);
    end
    for (int group = 0; group < NUM_USERS / 4; group++) begin
      quarter[group] =
          lower(lower(keys[4*group], keys[4*group+1]), lower(keys[4*group+2], keys[4*group+3]));
    end
    winner = lower(lower(quarter[0], quarter[1]), lower(quarter[2], quarter[3]));
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      win_valid_r  <= winner.valid;
      win_user_r   <= winner.user;
      win_offset_r <= winner.key[USER_W-1:0];
      win_rounds_r <= winner.key[KEY_W-1-:4];
    end
  end

  // A user ahead of the winner in its final round is visited once more than
  // one behind it. Visited users without an eligible codeword drop to zero.
  // The result is held and written back only when the pass is granted, so a
  // decision that is dropped at its commit step changes neither the deficits
  // nor the position.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= 1'b0;
      granted_user_r <= '0;
      held_r <= 1'b0;
    end else begin
      granted_r <= 1'b0;
      if (stage_r[1] && win_valid_r) begin
        granted_r <= 1'b1;
        granted_user_r <= win_user_r;
        held_r <= 1'b1;
      end else if (i_commit || (i_start && stage_r == '0)) begin
        held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[1] && win_valid_r) begin
      held_position_r <= win_user_r + 1'b1;
      for (int user = 0; user < NUM_USERS; user++) begin
        logic [USER_W-1:0] offset;
        logic [4:0] visits;
        logic [DEFICIT_W+4:0] total;
        offset = user_t'(user) - position_r;
        visits = {1'b0, win_rounds_r} + 5'(offset <= win_offset_r);
        total  = (DEFICIT_W + 5)'(deficit_r[user]) + (DEFICIT_W + 5)'(visits * weight_r[user]);
        held_deficit_r[user] <= deficit_r[user];
        if (user_t'(user) == win_user_r) begin
          held_deficit_r[user] <= deficit_t'(total - (DEFICIT_W + 5)'(PASS_COST));
        end else if (visits != '0) begin
          held_deficit_r[user] <= eligible_r[user] ? deficit_t'(total) : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r  <= '0;
      position_r <= '0;
    end else if (i_commit && held_r) begin
      deficit_r  <= held_deficit_r;
      position_r <= held_position_r;
    end
  end

  assign o_busy = stage_r != '0;
  assign o_done = stage_r[2];
  assign o_granted = granted_r;
  assign o_user = granted_user_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stage_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted_r |-> stage_r[2]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> held_r && !stage_r[0] && !stage_r[1]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !(i_start && stage_r == '0));

  for (genvar user = 0; user < NUM_USERS; user++) begin : g_user_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_r[1] && win_valid_r && user_t'(user) != win_user_r && eligible_r[user] |->
        32'(deficit_r[user]) + (32'(win_rounds_r) + 32'(user_t'(user) - position_r < win_offset_r)) *
        32'(weight_r[user]) < PASS_COST);
  end

endmodule
