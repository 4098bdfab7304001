module bnc_pass_select
  import bnc_pkg::*;
#(
    parameter int CODEWORDS = NUM_CW
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic      [CODEWORDS-1:0]      i_wait_extra,
    input  logic      [CODEWORDS-1:0]      i_retry,
    input  user_t     [CODEWORDS-1:0]      i_cw_user,
    input  job_t      [CODEWORDS-1:0]      i_cw_job,
    input  cw_t                            i_oldest,
    input  logic      [NUM_USERS-1:0]      i_user_room,
    input  logic      [NUM_USERS-1:0]      i_user_settling,
    input  logic                           i_settling,
    input  logic      [NUM_USERS-1:0][3:0] i_user_weight,
    input  logic      [ NUM_JOBS-1:0]      i_retry_candidate,
    input  cycle_t    [ NUM_JOBS-1:0]      i_deadline,
    input  logic      [ NUM_JOBS-1:0]      i_extra_open,
    input  logic      [ NUM_JOBS-1:0]      i_retry_open,
    input  logic                           i_engine_room,
    input  logic      [          3:0]      i_grant_pass,
    output logic                           o_commit,
    output cw_t                            o_commit_cw,
    output job_t                           o_commit_job,
    output logic                           o_commit_retry,
    output logic                           o_pass_valid,
    output logic                           o_pass_valid_nxt,
    input  logic                           i_pass_ready,
    output pass_cmd_t                      o_pass
);

  localparam int GROUPS = CODEWORDS >= 64 ? 16 : 2;
  localparam int GROUP_SIZE = CODEWORDS / GROUPS;
  localparam int MEMBER_W = $clog2(GROUP_SIZE);
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int INDEX_W = $clog2(CODEWORDS);

  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [2:0] {
    SELECT_IDLE,
    SELECT_DECIDE,
    SELECT_FIND,
    SELECT_PICK,
    SELECT_COMMIT,
    SELECT_OFFER
  } select_state_e;

  select_state_e state_r;
  logic retry_mode_r;
  job_t target_job_r;
  user_t target_user_r;

  // per-user candidates, one cycle behind the codeword table
  logic [NUM_USERS-1:0] eligible;
  logic [NUM_USERS-1:0] eligible_r;
  logic [NUM_USERS-1:0] candidate;

  // retries, earliest deadline first
  logic retry_valid;
  job_t retry_job;

  // deficit round robin
  logic drr_start;
  logic drr_commit;
  logic drr_busy;
  logic drr_done;
  logic drr_granted;
  user_t drr_user;

  // oldest matching codeword in two stages
  logic [CODEWORDS-1:0] match;
  logic [CODEWORDS-1:0] match_high;
  logic [GROUPS-1:0] any_high_r;
  logic [GROUPS-1:0] any_low_r;
  logic [GROUPS-1:0][MEMBER_W-1:0] first_high_r;
  logic [GROUPS-1:0][MEMBER_W-1:0] first_low_r;
  logic found;
  cw_t found_cw;
  logic found_r;
  cw_t found_cw_r;
  index_t found_index;
  job_t found_job_r;
  user_t found_user_r;
  logic commit_hold;
  logic commit_ok;
  logic pass_valid_r;
  logic pass_valid_nxt;
  pass_cmd_t pass_r;

  // waiting codewords of jobs that are open and fit the slot rule now
  logic [CODEWORDS-1:0] open_wait;

  always_comb begin
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      open_wait[cw] = i_wait_extra[cw] && i_extra_open[i_cw_job[cw]];
    end
  end

  for (genvar user = 0; user < NUM_USERS; user++) begin : g_user_eligible
    logic [CODEWORDS-1:0] waiting;

    always_comb begin
      for (int cw = 0; cw < CODEWORDS; cw++) begin
        waiting[cw] = open_wait[cw] && i_cw_user[cw] == user_t'(user);
      end
    end

    assign eligible[user] = waiting != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
    end else begin
      eligible_r <= eligible;
    end
  end

  assign candidate = eligible_r & i_user_room;

  bnc_edf_select #(
      .ENTRIES(NUM_JOBS)
  ) u_retry_select (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_retry_candidate),
      .i_deadline(i_deadline),
      .o_valid   (retry_valid),
      .o_index   (retry_job)
  );

  assign drr_start = state_r == SELECT_IDLE && !pass_valid_r && i_engine_room &&
      !(retry_valid && i_retry_candidate[retry_job]) && candidate != '0;

  bnc_drr u_drr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (drr_start),
      .i_commit   (drr_commit),
      .i_candidate(candidate),
      .i_weight   (i_user_weight),
      .o_busy     (drr_busy),
      .o_done     (drr_done),
      .o_granted  (drr_granted),
      .o_user     (drr_user)
  );

  // codewords of the target, oldest index first from the allocation ring's start
  always_comb begin
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      match[cw] = retry_mode_r ? i_retry[cw] && i_cw_job[cw] == target_job_r :
          open_wait[cw] && i_cw_user[cw] == target_user_r;
      match_high[cw] = match[cw] && cw_t'(cw) >= i_oldest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SELECT_FIND) begin
      for (int group = 0; group < GROUPS; group++) begin
        any_high_r[group] <= match_high[group*GROUP_SIZE+:GROUP_SIZE] != '0;
        any_low_r[group] <= match[group*GROUP_SIZE+:GROUP_SIZE] != '0;
        first_high_r[group] <= '0;
        first_low_r[group] <= '0;
        for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
          if (match_high[group*GROUP_SIZE+member]) begin
            first_high_r[group] <= MEMBER_W'(member);
          end
          if (match[group*GROUP_SIZE+member]) begin
            first_low_r[group] <= MEMBER_W'(member);
          end
        end
      end
    end
  end

  always_comb begin
    found = 1'b0;
    found_cw = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (any_low_r[group]) begin
        found = 1'b1;
        found_cw = cw_t'({GROUP_W'(group), first_low_r[group]});
      end
    end
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (any_high_r[group]) begin
        found_cw = cw_t'({GROUP_W'(group), first_high_r[group]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SELECT_PICK) begin
      found_r <= found;
      found_cw_r <= found_cw;
    end
  end

  assign found_index = index_t'(found_cw_r);

  // Owner of the chosen codeword, registered so that the commit step selects
  // by register. It is read again in every cycle of the commit step. An index
  // changes owner only at allocation, which also clears its pass flags, so a
  // commit never meets a stale owner.
  always_ff @(posedge i_clk) begin
    if (state_r == SELECT_PICK) begin
      found_job_r  <= i_cw_job[index_t'(found_cw)];
      found_user_r <= i_cw_user[index_t'(found_cw)];
    end else if (state_r == SELECT_COMMIT) begin
      found_job_r  <= i_cw_job[found_index];
      found_user_r <= i_cw_user[found_index];
    end
  end

  // The codeword is checked again, because its job can have closed or the
  // codeword been granted while the choice was made. The check waits while
  // the user's room or the catch-up charge has not yet taken in an admission
  // or a data symbol.
  assign commit_hold = state_r == SELECT_COMMIT && found_r &&
      (i_settling || i_user_settling[found_user_r]);
  assign commit_ok = state_r == SELECT_COMMIT && found_r && !commit_hold && i_engine_room &&
      i_user_room[found_user_r] &&
      (retry_mode_r ? i_retry[found_index] && i_retry_open[found_job_r] :
      i_wait_extra[found_index] && i_extra_open[found_job_r]);

  assign drr_commit = commit_ok && !retry_mode_r;

  assign pass_valid_nxt = commit_ok || (pass_valid_r && !i_pass_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SELECT_IDLE;
      retry_mode_r <= 1'b0;
      target_job_r <= '0;
      target_user_r <= '0;
      pass_valid_r <= 1'b0;
      pass_r <= '0;
    end else begin
      case (state_r)
        SELECT_IDLE: begin
          if (!pass_valid_r && i_engine_room && retry_valid && i_retry_candidate[retry_job]) begin
            state_r <= SELECT_FIND;
            retry_mode_r <= 1'b1;
            target_job_r <= retry_job;
          end else if (drr_start) begin
            state_r <= SELECT_DECIDE;
            retry_mode_r <= 1'b0;
          end
        end
        SELECT_DECIDE: begin
          if (drr_done) begin
            state_r <= drr_granted ? SELECT_FIND : SELECT_IDLE;
            target_user_r <= drr_user;
          end
        end
        SELECT_FIND: state_r <= SELECT_PICK;
        SELECT_PICK: state_r <= SELECT_COMMIT;
        SELECT_COMMIT: begin
          if (!commit_hold) begin
            state_r <= SELECT_IDLE;
          end
          if (commit_ok) begin
            pass_r.cw   <= found_cw_r;
            pass_r.job  <= found_job_r;
            pass_r.pass <= retry_mode_r ? '0 : i_grant_pass;
          end
        end
        default: state_r <= SELECT_IDLE;
      endcase
      pass_valid_r <= pass_valid_nxt;
    end
  end

  assign o_commit = commit_ok;
  assign o_commit_cw = found_cw_r;
  assign o_commit_job = found_job_r;
  assign o_commit_retry = retry_mode_r;
  assign o_pass_valid = pass_valid_r;
  assign o_pass_valid_nxt = pass_valid_nxt;
  assign o_pass = pass_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(
      o_pass
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) drr_start |-> !drr_busy);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SELECT_DECIDE |-> drr_busy || drr_done);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_ok |-> !pass_valid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_ok |-> !i_settling && !i_user_settling[i_cw_user[found_index]] &&
      i_user_room[i_cw_user[found_index]]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_ok |-> found_job_r == i_cw_job[found_index] && found_user_r == i_cw_user[found_index]);

endmodule
