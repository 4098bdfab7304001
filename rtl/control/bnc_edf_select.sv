module bnc_edf_select
  import bnc_pkg::*;
#(
    parameter  int ENTRIES = NUM_JOBS,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [ENTRIES-1:0] i_valid,
    input  cycle_t [ENTRIES-1:0] i_deadline,
    output logic                 o_valid,
    output logic   [INDEX_W-1:0] o_index
);

  localparam int STAGE_A = ENTRIES / 4;
  localparam int STAGE_B = STAGE_A / 4;

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    cycle_t             deadline;
  } candidate_t;

  // Deadlines wrap, so a is earlier than b when b - a is positive. Invalid
  // entries lose, and ties keep the lower index.
  function automatic logic beats(logic first_valid, cycle_t first_deadline, logic second_valid,
                                 cycle_t second_deadline, logic first_lower);
    cycle_t difference;
    difference = second_deadline - first_deadline;
    if (!first_valid) begin
      return 1'b0;
    end
    if (!second_valid) begin
      return 1'b1;
    end
    if (difference == '0) begin
      return first_lower;
    end
    return !difference[CYCLE_W-1];
  endfunction

  // All six pairs of a group are compared at once, so one subtraction sits
  // between registers.
  function automatic candidate_t earliest4(candidate_t [3:0] group);
    candidate_t winner;
    logic wins;
    winner = group[3];
    winner.valid = 1'b0;
    for (int member = 3; member >= 0; member--) begin
      wins = group[member].valid;
      for (int other = 0; other < 4; other++) begin
        if (other != member && !beats(
                group[member].valid,
                group[member].deadline,
                group[other].valid,
                group[other].deadline,
                member < other
            )) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        winner = group[member];
      end
    end
    return winner;
  endfunction

  candidate_t [ENTRIES-1:0] leaves;
  candidate_t [STAGE_A-1:0] stage_a_r;
  candidate_t [STAGE_B-1:0] stage_b_r;
  candidate_t winner_r;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      leaves[entry].valid = i_valid[entry];
      leaves[entry].index = INDEX_W'(entry);
      leaves[entry].deadline = i_deadline[entry];
    end
  end

  // two registered levels of four-way comparison and a final pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_a_r <= '0;
      stage_b_r <= '0;
      winner_r  <= '0;
    end else begin
      for (int group = 0; group < STAGE_A; group++) begin
        stage_a_r[group] <= earliest4(leaves[4*group+:4]);
      end
      for (int group = 0; group < STAGE_B; group++) begin
        stage_b_r[group] <= earliest4(stage_a_r[4*group+:4]);
      end
      winner_r <= beats(
          stage_b_r[1].valid, stage_b_r[1].deadline, stage_b_r[0].valid, stage_b_r[0].deadline, 1'b0
      ) ? stage_b_r[1] : stage_b_r[0];
    end
  end

  logic unused_deadline;

  assign unused_deadline = ^winner_r.deadline;
  assign o_valid = winner_r.valid;
  assign o_index = winner_r.index;

  // assertions
  if (ENTRIES != 32) begin : g_size_check
    $error("bnc_edf_select is arranged for 32 entries");
  end

endmodule
