module bnc_pass_control
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter int CODEWORDS = NUM_CW
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_admit,
    input  job_t                                                i_admit_slot,
    input  cw_t                                                 i_admit_base,
    input  logic           [NUM_CW_JOB_W-1:0]                   i_admit_count,
    input  user_t                                               i_admit_user,
    input  logic           [             3:0]                   i_admit_weight,
    input  logic           [             3:0]                   i_admit_max,
    input  logic           [    NUM_JOBS-1:0]                   i_valid,
    input  logic           [    NUM_JOBS-1:0]                   i_wait,
    input  logic           [    NUM_JOBS-1:0]                   i_run,
    input  user_t          [    NUM_JOBS-1:0]                   i_user,
    input  logic           [    NUM_JOBS-1:0][    COLUMN_W-1:0] i_columns,
    input  modulation_e    [    NUM_JOBS-1:0]                   i_modulation,
    input  cycle_t         [    NUM_JOBS-1:0]                   i_deadline,
    input  logic           [    NUM_JOBS-1:0]                   i_deadline_valid,
    input  logic           [    NUM_JOBS-1:0]                   i_release_due,
    input  logic           [    NUM_JOBS-1:0][     SLOTS_W-1:0] i_slots_left,
    input  logic           [    NUM_JOBS-1:0]                   i_sweeping,
    input  logic           [    NUM_JOBS-1:0]                   i_stopping,
    input  logic           [     SLOTS_W-1:0]                   i_catchup,
    input  logic                                                i_catchup_settling,
    input  cw_t                                                 i_oldest,
    input  user_cfg_t      [   NUM_USERS-1:0]                   i_users,
    input  logic                                                i_notice_valid,
    input  job_t                                                i_notice_job,
    input  logic                                                i_first_ready,
    input  logic                                                i_extra_ready,
    input  logic           [    NUM_JOBS-1:0]                   i_first_jobs,
    input  logic           [    NUM_JOBS-1:0]                   i_extra_jobs,
    input  cw_ready_t                                           i_cw_ready,
    input  logic                                                i_result_take,
    input  decode_result_t                                      i_result,
    input  logic                                                i_result_engine,
    input  job_t           [ NUM_ENGINES-1:0]                   i_result_jobs,
    output logic                                                o_result_extra,
    input  logic                                                i_publish_valid,
    input  publish_t                                            i_publish,
    input  logic                                                i_pass_done_valid,
    input  pass_cmd_t                                           i_pass_done,
    input  logic                                                i_queue_taken,
    input  job_t                                                i_queue_taken_job,
    output logic                                                o_queue_push,
    output cw_t                                                 o_queue_cw,
    output job_t                                                o_queue_job,
    output logic           [             3:0]                   o_queue_pass,
    output logic           [    NUM_JOBS-1:0][             1:0] o_final_add,
    output logic           [    NUM_JOBS-1:0]                   o_drop_add,
    output logic           [    NUM_JOBS-1:0]                   o_slot_drop_add,
    output logic           [    NUM_JOBS-1:0]                   o_drop_undecoded,
    output logic           [    NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] o_closed_final,
    output logic           [    NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] o_closed_drops,
    output logic           [    NUM_JOBS-1:0]                   o_detect_open,
    output logic           [    NUM_JOBS-1:0]                   o_closed,
    output logic           [    NUM_JOBS-1:0]                   o_publish_open,
    output cw_soft_t       [   CODEWORDS-1:0]                   o_cw_soft,
    output logic                                                o_pass_valid,
    output logic                                                o_pass_valid_nxt,
    input  logic                                                i_pass_ready,
    output pass_cmd_t                                           o_pass
);

  localparam int PAGES_W = 8;
  localparam int HELD_W = 17;
  localparam int OPEN_W = 3;

  typedef logic [NUM_CW_JOB_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;

  // pages of one codeword, ceil(Qm ceil(C / 16) / 32)
  function automatic logic [PAGES_W-1:0] codeword_pages(logic [COLUMN_W-1:0] columns,
                                                        modulation_e modulation);
    logic [COLUMN_W+3:0] words;
    words = (((COLUMN_W + 4)'(columns) + (COLUMN_W + 4)'(15)) >> 4) *
        (COLUMN_W + 4)'(bits_per_symbol(modulation));
    return PAGES_W'((words + (COLUMN_W + 4)'(31)) >> 5);
  endfunction

  // Detection of a pass is bounded by two cycles per subcarrier doubled for
  // the sweep's share, plus one symbol's sweep in progress and the yield time.
  function automatic logic [SLOTS_W-1:0] slots_needed(logic [COLUMN_W-1:0] columns);
    logic [COLUMN_W+3:0] bound;
    logic [COLUMN_W+3:0] slots;
    bound = (COLUMN_W + 4)'({columns, 2'b00}) + (COLUMN_W + 4)'(DETECT_FIXED + SLOT_CYCLES - 1);
    slots = (bound >> $clog2(SLOT_CYCLES)) + 1'b1;
    return slots > (COLUMN_W + 4)'(2 ** SLOTS_W - 1) ? '1 : SLOTS_W'(slots);
  endfunction

  // per-job state
  logic [NUM_JOBS-1:0][3:0] max_r;
  logic [NUM_JOBS-1:0][PAGES_W-1:0] pages_r;
  logic [NUM_JOBS-1:0][SLOTS_W-1:0] needed_r;
  count_t [NUM_JOBS-1:0] parked_r;
  count_t [NUM_JOBS-1:0] retry_r;
  logic [NUM_JOBS-1:0][OPEN_W-1:0] detect_r;
  logic [NUM_JOBS-1:0][OPEN_W-1:0] pending_r;
  logic signed [NUM_JOBS-1:0][OPEN_W-1:0] publish_open_r;
  held_t [NUM_JOBS-1:0] held_r;
  logic [NUM_JOBS-1:0] noticed_r;
  logic [NUM_JOBS-1:0] extra_closed_r;
  logic [NUM_JOBS-1:0] retry_closed_r;
  logic [NUM_JOBS-1:0] extra_done_r;
  logic [NUM_JOBS-1:0] retry_done_r;
  logic [NUM_JOBS-1:0] extra_close;
  logic [NUM_JOBS-1:0] retry_close;
  logic [NUM_JOBS-1:0] extra_open;
  logic [NUM_JOBS-1:0] retry_open;
  logic [NUM_JOBS-1:0] retry_candidate;
  logic [NUM_JOBS-1:0] slot_short;
  logic [NUM_JOBS-1:0] fits;
  logic [NUM_JOBS-1:0] slot_short_r;
  logic [NUM_JOBS-1:0] fits_r;

  // per-user state
  logic [NUM_USERS-1:0][3:0] weight_r;
  logic [NUM_USERS-1:0][PAGES_W-1:0] user_pages_r;
  held_t [NUM_USERS-1:0] user_held_r;
  logic [NUM_USERS-1:0] user_live;
  logic [NUM_USERS-1:0] user_sweeping;
  logic [NUM_USERS-1:0] room_r;
  logic [OPEN_W:0] pending_total_r;
  logic [OPEN_W:0] pending_total_next;
  logic engine_room;
  held_t [NUM_USERS-1:0] user_held_rest;
  held_t [NUM_USERS-1:0] user_held_next;
  logic [1:0] admit_d_r;
  job_t [1:0] admit_slot_d_r;
  user_t [1:0] admit_user_d_r;
  logic [NUM_USERS-1:0] settling;
  logic [NUM_USERS-1:0] settling_r;
  logic [NUM_JOBS-1:0] counting;
  logic [NUM_JOBS-1:0] pending_add;
  logic [NUM_JOBS-1:0] pending_sub;
  logic [NUM_JOBS-1:0] held_add;
  logic [NUM_JOBS-1:0] held_sub;
  held_t [NUM_JOBS-1:0] pages_negated;
  logic [NUM_USERS-1:0][NUM_JOBS-1:0] user_counting;

  // codeword table and pass choice
  logic [3:0] ready_pass;
  logic [3:0] grant_pass;
  logic [3:0] result_pass;
  logic [1:0] end_valid;
  job_t [1:0] end_job;
  logic [1:0] end_final;
  logic [CODEWORDS-1:0] wait_extra;
  logic [CODEWORDS-1:0] retry_mask;
  logic [CODEWORDS-1:0] in_flight;
  user_t [CODEWORDS-1:0] cw_user;
  job_t [CODEWORDS-1:0] cw_job;
  logic commit;
  cw_t commit_cw;
  job_t commit_job;
  logic commit_retry;
  logic close_valid;
  job_t close_job;
  logic close_extra;
  logic close_retry;

  // per-job user tests
  logic [NUM_JOBS-1:0] quota_short_r;
  logic [NUM_JOBS-1:0] weight_zero_r;

  // report kinds per job
  logic [NUM_JOBS-1:0] first_dropped;
  logic [NUM_JOBS-1:0] retry_dropped;
  logic [NUM_JOBS-1:0] extra_dropped;
  logic pass_reported;

  assign first_dropped = i_cw_ready.dropped ? i_first_jobs : '0;
  assign retry_dropped = (i_cw_ready.dropped && ready_pass == '0) ? i_extra_jobs : '0;
  assign extra_dropped = (i_cw_ready.dropped && ready_pass != '0) ? i_extra_jobs : '0;
  assign pass_reported = i_extra_ready && !i_cw_ready.dropped;

  // The quota and weight tests of each job lead into the grant, so they are
  // registered from the pages and the user's weight that the next cycle
  // will hold. The cycle after a job's own admission finds it waiting and
  // never reads them. The quota comes from the user table of the cycle
  // before, so a change of USER_CTRL closes a job one cycle after it
  // reaches rate recovery.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quota_short_r <= '0;
      weight_zero_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        logic [3:0] weight_next;
        quota_short_r[job] <= !i_users[i_user[job]].enable ||
            held_t'(codeword_pages(i_columns[job], i_modulation[job])) >
            held_t'(i_users[i_user[job]].quota);
        weight_next = (i_admit && i_admit_user == i_user[job]) ? i_admit_weight :
            weight_r[i_user[job]];
        weight_zero_r[job] <= weight_next == '0;
      end
    end
  end

  // Closing a job for further passes is sticky and uses the fixed bound alone.
  // The catch-up charge only holds grants back while the sweep is behind.
  // Both slot tests are registered to keep the frame table off the grant path.
  // They change only after a data symbol, and the commit step waits out the
  // settling cycles, so no grant is judged on a test one cycle old.
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      slot_short[job] = needed_r[job] > i_slots_left[job];
      fits[job] = (SLOTS_W + 1)'(needed_r[job]) + (SLOTS_W + 1)'(i_catchup) <=
          (SLOTS_W + 1)'(i_slots_left[job]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_short_r <= '0;
      fits_r <= '0;
    end else begin
      slot_short_r <= slot_short;
      fits_r <= fits;
    end
  end

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      logic started;
      started = i_valid[job] && !i_wait[job];
      retry_close[job] = started &&
          (!i_run[job] || i_release_due[job] || slot_short_r[job] || quota_short_r[job]);
      extra_close[job] = retry_close[job] ||
          (started && (weight_zero_r[job] || max_r[job] <= 4'd1));
      extra_open[job] = !extra_closed_r[job] && !extra_close[job] && fits_r[job];
      retry_open[job] = !retry_closed_r[job] && !retry_close[job] && fits_r[job];
      retry_candidate[job] = retry_r[job] != '0 && retry_open[job] && i_deadline_valid[job] &&
          room_r[i_user[job]];
    end
  end

  // one closed job per cycle moves its waiting codewords to final
  always_comb begin
    close_valid = 1'b0;
    close_job   = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      if ((extra_closed_r[job] && !extra_done_r[job]) ||
          (retry_closed_r[job] && !retry_done_r[job])) begin
        close_valid = 1'b1;
        close_job   = job_t'(job);
      end
    end
    close_extra = extra_closed_r[close_job] && !extra_done_r[close_job];
    close_retry = retry_closed_r[close_job] && !retry_done_r[close_job];
  end

  always_comb begin
    o_final_add = '0;
    o_drop_add = '0;
    o_slot_drop_add = '0;
    o_drop_undecoded = '0;
    o_closed_final = '0;
    o_closed_drops = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      for (int source = 0; source < 2; source++) begin
        if (end_valid[source] && end_final[source] && end_job[source] == job_t'(job)) begin
          o_final_add[job] = o_final_add[job] + 1'b1;
        end
      end
      // every quota drop of a first pass or an extra pass counts, also when a retry decodes
      // the codeword later, so that no quota violation goes unreported
      // a codeword that met the data-slot guard is final and counted apart from quota drops
      if ((extra_dropped[job] || first_dropped[job]) && !i_cw_ready.rewritten) begin
        o_drop_add[job] = 1'b1;
      end
      if ((extra_dropped[job] || first_dropped[job] || retry_dropped[job]) && i_cw_ready.rewritten) begin
        o_slot_drop_add[job] = 1'b1;
      end
      if (extra_dropped[job] || ((first_dropped[job] || retry_dropped[job]) &&
                                 (retry_close[job] || retry_closed_r[job] || i_cw_ready.rewritten))) begin
        o_final_add[job] = o_final_add[job] + 1'b1;
        o_drop_undecoded[job] = !extra_dropped[job];
      end
      if (close_valid && close_job == job_t'(job)) begin
        o_closed_final[job] = (close_extra ? parked_r[job] : '0) +
            (close_retry ? retry_r[job] : '0);
        o_closed_drops[job] = close_retry ? retry_r[job] : '0;
      end
    end
  end

  // per-job counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= '0;
      pages_r <= '0;
      needed_r <= '0;
      parked_r <= '0;
      retry_r <= '0;
      detect_r <= '0;
      pending_r <= '0;
      publish_open_r <= '0;
      held_r <= '0;
      noticed_r <= '0;
      extra_closed_r <= '0;
      retry_closed_r <= '0;
      extra_done_r <= '0;
      retry_done_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        pages_r[job]  <= codeword_pages(i_columns[job], i_modulation[job]);
        needed_r[job] <= slots_needed(i_columns[job]);
        if (i_admit && i_admit_slot == job_t'(job)) begin
          max_r[job] <= i_admit_max;
          parked_r[job] <= '0;
          retry_r[job] <= '0;
          detect_r[job] <= '0;
          pending_r[job] <= '0;
          publish_open_r[job] <= '0;
          held_r[job] <= '0;
          noticed_r[job] <= 1'b0;
          extra_closed_r[job] <= 1'b0;
          retry_closed_r[job] <= 1'b0;
          extra_done_r[job] <= 1'b0;
          retry_done_r[job] <= 1'b0;
        end else begin
          logic commit_here;
          logic notice_here;
          commit_here = pending_add[job];
          notice_here = i_notice_valid && i_notice_job == job_t'(job);

          extra_closed_r[job] <= extra_closed_r[job] || extra_close[job];
          retry_closed_r[job] <= retry_closed_r[job] || retry_close[job];
          if (notice_here) begin
            noticed_r[job] <= 1'b1;
          end

          // codewords waiting for an extra pass or a retry
          if (close_valid && close_job == job_t'(job)) begin
            if (close_extra) begin
              parked_r[job] <= '0;
              extra_done_r[job] <= 1'b1;
            end
            if (close_retry) begin
              retry_r[job] <= '0;
              retry_done_r[job] <= 1'b1;
            end
          end else begin
            // the grant comes last, as a select between two sums
            count_t parked_rest;
            logic retry_up;
            logic retry_down;
            parked_rest = parked_r[job] +
                count_t'(end_valid[0] && !end_final[0] && end_job[0] == job_t'(job)) +
                count_t'(end_valid[1] && !end_final[1] && end_job[1] == job_t'(job));
            parked_r[job] <= (commit_here && !commit_retry) ? parked_rest - 1'b1 : parked_rest;

            // the report and the grant only select among sums formed from registers
            retry_up = (first_dropped[job] || retry_dropped[job]) && !retry_close[job] &&
                !retry_closed_r[job] && !i_cw_ready.rewritten;
            retry_down = commit_here && commit_retry;
            if (retry_up && !retry_down) begin
              retry_r[job] <= retry_r[job] + 1'b1;
            end else if (retry_down && !retry_up) begin
              retry_r[job] <= retry_r[job] - 1'b1;
            end
          end

          // Extrinsic streams whose publish report is still due, negative while
          // a report runs ahead of its result.
          publish_open_r[job] <= publish_open_r[job] +
              OPEN_W'(i_result_take && i_result.extrinsic_sent && i_result.job == job_t'(job)) -
              OPEN_W'(i_publish_valid && i_publish.job == job_t'(job));

          // passes granted and not yet through detection
          detect_r[job] <= detect_r[job] + OPEN_W'(commit_here) -
              OPEN_W'(i_pass_done_valid && i_pass_done.job == job_t'(job));

          // per-codeword passes granted and without a decode command yet
          if (!counting[job]) begin
            pending_r[job] <= '0;
          end else begin
            pending_r[job] <= pending_r[job] + OPEN_W'(pending_add[job]) -
                OPEN_W'(pending_sub[job]);
          end

          // pages that the job's codewords can hold
          if (!counting[job]) begin
            held_r[job] <= '0;
          end else if (held_add[job] && !held_sub[job]) begin
            held_r[job] <= held_r[job] + held_t'(pages_r[job]);
          end else if (held_sub[job] && !held_add[job]) begin
            held_r[job] <= held_r[job] - held_t'(pages_r[job]);
          end
        end
      end
    end
  end

  // Page and pass events count only until the job's stop notice, which takes
  // the job's whole remainder off its user at once.
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      counting[job] = !noticed_r[job] && !(i_notice_valid && i_notice_job == job_t'(job));
      pending_add[job] = commit && commit_job == job_t'(job);
      pending_sub[job] = (i_queue_taken && i_queue_taken_job == job_t'(job)) ||
          (i_extra_jobs[job] && i_cw_ready.dropped);
      held_add[job] = pending_add[job] || (i_first_jobs[job] && !i_cw_ready.dropped);
      held_sub[job] = (i_result_take && i_result.job == job_t'(job)) ||
          (i_extra_jobs[job] && i_cw_ready.dropped);
    end
  end

  // per-user weight, page estimate and room
  always_comb begin
    user_live = '0;
    user_sweeping = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (i_valid[job]) begin
        user_live[i_user[job]] = 1'b1;
        if (i_sweeping[job]) begin
          user_sweeping[i_user[job]] = 1'b1;
        end
      end
    end
  end

  // The report's job number arrives late, so it only selects per-job terms
  // that are formed from registers beforehand.
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      pages_negated[job] = '0 - held_t'(pages_r[job]);
      for (int user = 0; user < NUM_USERS; user++) begin
        user_counting[user][job] = counting[job] && i_user[job] == user_t'(user);
      end
    end
  end

  // At most five page events in a cycle, each for one job and so one user.
  // The stop notice and the grant's pages come from registers and are summed
  // first. The report and the result then enter as the last two terms, and
  // the commit, the latest signal of the cycle, selects between two sums.
  always_comb begin
    job_t report_job;
    job_t notice_job;
    logic report_add;
    logic report_sub;
    report_job = i_cw_ready.job;
    notice_job = i_notice_job;
    report_add = i_first_ready && !i_cw_ready.dropped;
    report_sub = i_extra_ready && i_cw_ready.dropped;
    for (int user = 0; user < NUM_USERS; user++) begin
      held_t settled;
      held_t granted;
      held_t report;
      held_t result;
      settled = user_held_r[user];
      if (i_notice_valid && !noticed_r[notice_job] && i_user[notice_job] == user_t'(user)) begin
        settled = settled - held_r[notice_job];
      end
      granted = settled;
      if (counting[commit_job] && i_user[commit_job] == user_t'(user)) begin
        granted = settled + held_t'(pages_r[commit_job]);
      end
      report = '0;
      if (user_counting[user][report_job]) begin
        if (report_add) begin
          report = held_t'(pages_r[report_job]);
        end else if (report_sub) begin
          report = pages_negated[report_job];
        end
      end
      // each engine's offer is looked up before the arbitration's choice is known
      result = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        job_t result_job;
        result_job = i_result_jobs[engine];
        if (i_result_take && i_result_engine == 1'(engine) && counting[result_job] &&
            i_user[result_job] == user_t'(user)) begin
          result = held_t'(pages_r[result_job]);
        end
      end
      user_held_rest[user] = settled + report - result;
      user_held_next[user] = commit ? granted + report - result : user_held_rest[user];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_r <= '0;
      user_pages_r <= '0;
      user_held_r <= '0;
      room_r <= '0;
      admit_d_r <= '0;
      admit_slot_d_r <= '0;
      admit_user_d_r <= '0;
      settling_r <= '0;
    end else begin
      admit_d_r <= {admit_d_r[0], i_admit};
      admit_slot_d_r <= {admit_slot_d_r[0], i_admit_slot};
      admit_user_d_r <= {admit_user_d_r[0], i_admit_user};
      settling_r <= settling;
      user_held_r <= user_held_next;
      for (int user = 0; user < NUM_USERS; user++) begin
        held_t reserve;
        held_t need;
        if (i_admit && i_admit_user == user_t'(user)) begin
          weight_r[user] <= i_admit_weight;
        end

        // Largest codeword of the user's live jobs. The admitted job's pages
        // are read two cycles after admission, when pages_r has followed the
        // job table, because the slot can still hold a former job's value.
        if (!user_live[user]) begin
          user_pages_r[user] <= '0;
        end else if (admit_d_r[1] && i_user[admit_slot_d_r[1]] == user_t'(user) &&
                     pages_r[admit_slot_d_r[1]] > user_pages_r[user]) begin
          user_pages_r[user] <= pages_r[admit_slot_d_r[1]];
        end

        reserve = user_sweeping[user] ? held_t'({user_pages_r[user], 1'b0}) : '0;
        need = user_held_r[user] + reserve + held_t'(user_pages_r[user]);
        room_r[user] <= i_users[user].enable && need <= held_t'(i_users[user].quota) &&
            !settling[user];
      end
    end
  end

  // A user's room is held low until an admitted job's pages are in n_max.
  always_comb begin
    for (int user = 0; user < NUM_USERS; user++) begin
      settling[user] = (i_admit && i_admit_user == user_t'(user)) ||
          (admit_d_r[0] && admit_user_d_r[0] == user_t'(user)) ||
          (admit_d_r[1] && admit_user_d_r[1] == user_t'(user));
    end
  end

  // engine room, at most one detected but undecoded pass per engine
  always_comb begin
    pending_total_next = pending_total_r;
    if (commit && counting[commit_job]) begin
      pending_total_next = pending_total_next + 1'b1;
    end
    if (i_queue_taken && counting[i_queue_taken_job]) begin
      pending_total_next = pending_total_next - 1'b1;
    end
    if (i_extra_ready && i_cw_ready.dropped && counting[i_cw_ready.job]) begin
      pending_total_next = pending_total_next - 1'b1;
    end
    if (i_notice_valid && !noticed_r[i_notice_job]) begin
      pending_total_next = pending_total_next - (OPEN_W + 1)'(pending_r[i_notice_job]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_total_r <= '0;
    end else begin
      pending_total_r <= pending_total_next;
    end
  end

  assign engine_room = 32'(pending_total_r) < NUM_ENGINES;

  bnc_cw_table #(
      .CODEWORDS(CODEWORDS)
  ) u_cw_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_admit        (i_admit),
      .i_admit_base   (i_admit_base),
      .i_admit_count  (i_admit_count),
      .i_admit_job    (i_admit_slot),
      .i_admit_user   (i_admit_user),
      .i_max_passes   (max_r),
      .i_extra_closed (extra_closed_r | extra_close),
      .i_retry_closed (retry_closed_r | retry_close),
      .i_ready_valid  (i_first_ready || i_extra_ready),
      .i_ready        (i_cw_ready),
      .o_ready_pass   (ready_pass),
      .i_grant_valid  (commit),
      .i_grant_cw     (commit_cw),
      .i_grant_retry  (commit_retry),
      .o_grant_pass   (grant_pass),
      .i_result_valid (i_result_take),
      .i_result       (i_result),
      .o_result_pass  (result_pass),
      .i_publish_valid(i_publish_valid),
      .i_publish      (i_publish),
      .i_close_valid  (close_valid),
      .i_close_job    (close_job),
      .i_close_extra  (close_extra),
      .i_close_retry  (close_retry),
      .i_stopping     (i_stopping),
      .o_end_valid    (end_valid),
      .o_end_job      (end_job),
      .o_end_final    (end_final),
      .o_cw_soft      (o_cw_soft),
      .o_wait_extra   (wait_extra),
      .o_retry        (retry_mask),
      .o_in_flight    (in_flight),
      .o_user         (cw_user),
      .o_job          (cw_job)
  );

  bnc_pass_select #(
      .CODEWORDS(CODEWORDS)
  ) u_pass_select (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wait_extra     (wait_extra),
      .i_retry          (retry_mask),
      .i_cw_user        (cw_user),
      .i_cw_job         (cw_job),
      .i_oldest         (i_oldest),
      .i_user_room      (room_r),
      .i_user_settling  (settling_r),
      .i_settling       (i_catchup_settling),
      .i_user_weight    (weight_r),
      .i_retry_candidate(retry_candidate),
      .i_deadline       (i_deadline),
      .i_extra_open     (extra_open),
      .i_retry_open     (retry_open),
      .i_engine_room    (engine_room),
      .i_grant_pass     (grant_pass),
      .o_commit         (commit),
      .o_commit_cw      (commit_cw),
      .o_commit_job     (commit_job),
      .o_commit_retry   (commit_retry),
      .o_pass_valid     (o_pass_valid),
      .o_pass_valid_nxt (o_pass_valid_nxt),
      .i_pass_ready     (i_pass_ready),
      .o_pass           (o_pass)
  );

  // decode requests of per-codeword passes
  assign o_queue_push = pass_reported;
  assign o_queue_cw = i_cw_ready.cw;
  assign o_queue_job = i_cw_ready.job;
  assign o_queue_pass = ready_pass;
  assign o_result_extra = result_pass != '0;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      o_detect_open[job] = detect_r[job] != '0;
      o_closed[job] = extra_done_r[job] && retry_done_r[job];
      o_publish_open[job] = publish_open_r[job] != '0;
    end
  end

  logic unused_signals;

  assign unused_signals = ^{in_flight, i_pass_done.cw, i_pass_done.pass};

  // assertions
  // the slot rule of every commit, from the frame table's registers as they stand
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> needed_r[commit_job] <= i_slots_left[commit_job] && !i_release_due[commit_job]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> (commit_retry ? retry_r[commit_job] != '0 : parked_r[commit_job] != '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_done_valid |-> detect_r[i_pass_done.job] != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_take |-> i_result.job == i_result_jobs[i_result_engine]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_queue_taken && !noticed_r[i_queue_taken_job] |-> pending_r[i_queue_taken_job] != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_total_r <= (OPEN_W + 1)'(NUM_ENGINES));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> fits[commit_job] && !i_catchup_settling);

  // quota room of every commit, recomputed from the job table of the cycle before
  logic [NUM_USERS-1:0] room_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_check_r <= '0;
    end else begin
      for (int user = 0; user < NUM_USERS; user++) begin
        logic [PAGES_W-1:0] largest;
        held_t need;
        largest = '0;
        for (int job = 0; job < NUM_JOBS; job++) begin
          if (i_valid[job] && i_user[job] == user_t'(user) &&
              codeword_pages(i_columns[job], i_modulation[job]) > largest) begin
            largest = codeword_pages(i_columns[job], i_modulation[job]);
          end
        end
        need = user_held_r[user] + held_t'(largest) +
            (user_sweeping[user] ? held_t'({largest, 1'b0}) : '0);
        room_check_r[user] <= i_users[user].enable && need <= held_t'(i_users[user].quota);
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> room_check_r[i_user[commit_job]] && !settling_r[i_user[commit_job]]);

  // the registered user tests against the tables as they stand
  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_user_test_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[job] && !i_wait[job] |-> weight_zero_r[job] == (weight_r[i_user[job]] == '0));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[job] && !i_wait[job] && $stable(i_users) |->
        quota_short_r[job] == (!i_users[i_user[job]].enable ||
        held_t'(pages_r[job]) > held_t'(i_users[i_user[job]].quota)));
  end

  // every live job's codeword counts in its user's n_max once admission has settled
  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_pages_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[job] && !(i_admit && i_admit_slot == job_t'(job)) &&
        !(admit_d_r[0] && admit_slot_d_r[0] == job_t'(job)) &&
        !(admit_d_r[1] && admit_slot_d_r[1] == job_t'(job)) |->
        user_pages_r[i_user[job]] >= pages_r[job]);
  end

endmodule
