module tb_progress_fv;
  import bnc_pkg::*;
  import bnc_control_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   seed;

  always #1 clk = !clk;

  function automatic logic chance(int per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // round robin
  logic drr_start;
  logic drr_commit;
  logic [NUM_USERS-1:0] drr_candidate;
  logic [NUM_USERS-1:0][3:0] drr_weight;
  user_t drr_tracked;

  bnc_drr_fv u_drr_fv (
      .i_clk      (clk),
      .i_start    (drr_start),
      .i_commit   (drr_commit),
      .i_candidate(drr_candidate),
      .i_weight   (drr_weight),
      .i_tracked  (drr_tracked)
  );

  // dispatch
  logic [NUM_JOBS-1:0] candidate;
  logic [NUM_JOBS-1:0][2:0] deadline_offset;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] next;
  cw_t [NUM_JOBS-1:0] cw_base;
  logic admit;
  job_t admit_slot;
  job_param_t admit_param;
  logic mark;
  cw_t mark_cw;
  logic mark_dropped;
  logic queue_push;
  cw_t queue_cw;
  job_t queue_job;
  logic [3:0] queue_pass;
  logic [NUM_JOBS-1:0] release_due;
  logic decode_ready;
  logic result;
  logic result_engine;
  job_t dispatch_tracked;

  bnc_dispatch_fv u_dispatch_fv (
      .i_clk            (clk),
      .i_candidate      (candidate),
      .i_deadline_offset(deadline_offset),
      .i_next           (next),
      .i_cw_base        (cw_base),
      .i_admit          (admit),
      .i_admit_slot     (admit_slot),
      .i_admit_param    (admit_param),
      .i_mark           (mark),
      .i_mark_cw        (mark_cw),
      .i_mark_dropped   (mark_dropped),
      .i_queue_push     (queue_push),
      .i_queue_cw       (queue_cw),
      .i_queue_job      (queue_job),
      .i_queue_pass     (queue_pass),
      .i_release_due    (release_due),
      .i_decode_ready   (decode_ready),
      .i_result         (result),
      .i_result_engine  (result_engine),
      .i_tracked        (dispatch_tracked)
  );

  // job table
  logic table_admit;
  job_t table_admit_slot;
  logic [3:0] admit_record;
  logic [NUM_JOBS-1:0] abort_hit;
  logic frame_start;
  logic [3:0] frame_start_record;
  logic [15:0] orphan;
  logic [15:0] frame_end;
  logic retire;
  logic [3:0] retire_record;
  logic [NUM_JOBS-1:0] finish;
  logic [NUM_JOBS-1:0] drained;
  logic [NUM_JOBS-1:0] pushed;
  job_t table_tracked;

  bnc_job_table_fv u_job_table_fv (
      .i_clk               (clk),
      .i_admit             (table_admit),
      .i_admit_slot        (table_admit_slot),
      .i_admit_record      (admit_record),
      .i_abort_hit         (abort_hit),
      .i_frame_start       (frame_start),
      .i_frame_start_record(frame_start_record),
      .i_orphan            (orphan),
      .i_frame_end         (frame_end),
      .i_retire            (retire),
      .i_retire_record     (retire_record),
      .i_finish            (finish),
      .i_drained           (drained),
      .i_pushed            (pushed),
      .i_tracked           (table_tracked)
  );

  // completion order
  logic immediate;
  logic account_admit;
  job_t account_admit_slot;
  logic [NUM_JOBS-1:0] account_finish;
  logic [NUM_JOBS-1:0] account_release;
  logic compl_ready;
  job_t account_tracked;

  bnc_job_account_fv u_job_account_fv (
      .i_clk        (clk),
      .i_immediate  (immediate),
      .i_admit      (account_admit),
      .i_admit_slot (account_admit_slot),
      .i_finish     (account_finish),
      .i_release    (account_release),
      .i_compl_ready(compl_ready),
      .i_tracked    (account_tracked)
  );

  // Inputs change slowly, so that a user or job stays eligible for long
  // enough to reach the bounds.
  task automatic drive();
    drr_start  = chance(700);
    drr_commit = chance(300);
    for (int user = 0; user < NUM_USERS; user++) begin
      if (chance(20)) drr_candidate[user] = !drr_candidate[user];
      if (chance(5)) drr_weight[user] = 4'($urandom % 16);
    end
    if (chance(50)) drr_candidate[drr_tracked] = 1'b1;

    for (int job = 0; job < NUM_JOBS; job++) begin
      if (chance(30)) candidate[job] = !candidate[job];
      if (!candidate[job] || chance(2)) deadline_offset[job] = 3'($urandom);
      if (chance(50)) next[job] = NUM_CW_JOB_W'($urandom % 4);
      if (chance(10)) cw_base[job] = cw_t'($urandom % 4);
      if (chance(10)) release_due[job] = !release_due[job];
    end
    if (chance(100)) deadline_offset[dispatch_tracked] = '0;
    if (chance(20)) candidate[dispatch_tracked] = 1'b1;
    admit = chance(50);
    admit_slot = job_t'($urandom);
    admit_param = job_param_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    mark = chance(200);
    mark_cw = cw_t'($urandom % 4);
    mark_dropped = chance(300);
    queue_push = chance(100);
    queue_cw = cw_t'($urandom % 4);
    queue_job = job_t'($urandom);
    queue_pass = 4'($urandom);
    decode_ready = chance(300);
    result = chance(300);
    result_engine = 1'($urandom);

    table_admit = chance(200);
    table_admit_slot = chance(300) ? table_tracked : job_t'($urandom);
    admit_record = 4'($urandom);
    abort_hit = '0;
    if (chance(5)) abort_hit[$urandom%NUM_JOBS] = 1'b1;
    frame_start = chance(50);
    frame_start_record = 4'($urandom);
    orphan = '0;
    frame_end = '0;
    if (chance(3)) orphan[$urandom%16] = 1'b1;
    if (chance(3)) frame_end[$urandom%16] = 1'b1;
    retire = chance(100);
    retire_record = 4'($urandom);
    finish = '0;
    if (chance(20)) finish[$urandom%NUM_JOBS] = 1'b1;
    drained = NUM_JOBS'({$urandom}) & NUM_JOBS'({$urandom});
    pushed = NUM_JOBS'({$urandom});

    immediate = chance(100);
    compl_ready = chance(300);
    account_admit = chance(300);
    account_admit_slot = job_t'($urandom);
    account_finish = '0;
    account_release = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (chance(15)) account_finish[job] = 1'b1;
      if (chance(30)) account_release[job] = 1'b1;
    end
  endtask

  // how far each bound was approached
  int drr_grants;
  int drr_lost_max;
  int served;
  int waited_max;
  int watchdog_exits;
  int age_max;
  int loaded;
  int account_waited_max;

  always @(posedge clk) begin
    if (u_drr_fv.tracked_granted && u_drr_fv.waiting_r) begin
      drr_grants <= drr_grants + 1;
      if (int'(u_drr_fv.lost_r) > drr_lost_max) drr_lost_max <= int'(u_drr_fv.lost_r);
    end
    if (u_dispatch_fv.preferred && u_dispatch_fv.served) begin
      served <= served + 1;
      if (int'(u_dispatch_fv.waited_r) > waited_max) waited_max <= int'(u_dispatch_fv.waited_r);
    end
    if (u_job_table_fv.tracked_open) begin
      if (int'(u_job_table_fv.age_r) > age_max) age_max <= int'(u_job_table_fv.age_r);
    end
    if (u_job_account_fv.pushed[account_tracked] && u_job_account_fv.first) begin
      loaded <= loaded + 1;
      if (int'(u_job_account_fv.waited_r) > account_waited_max) begin
        account_waited_max <= int'(u_job_account_fv.waited_r);
      end
    end
    if (u_job_table_fv.watch_compare && u_job_table_fv.u_job_table.watchdog_hit != '0) begin
      watchdog_exits <= watchdog_exits + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drr_grants = 0;
    drr_lost_max = 0;
    served = 0;
    waited_max = 0;
    watchdog_exits = 0;
    age_max = 0;
    loaded = 0;
    account_waited_max = 0;
    account_tracked = job_t'($urandom);
    drr_tracked = user_t'($urandom);
    dispatch_tracked = job_t'($urandom);
    table_tracked = job_t'($urandom);
    drr_candidate = '0;
    drr_weight = '0;
    candidate = '0;
    deadline_offset = '0;
    next = '0;
    cw_base = '0;
    release_due = '0;
    drr_weight[drr_tracked] = 4'(1 + $urandom % 2);
    drive();
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end
    $display("round robin: %0d tracked grants, at most %0d decisions lost", drr_grants,
             drr_lost_max);
    $display("dispatch: %0d reservations of the preferred job, at most %0d cycles waited", served,
             waited_max);
    $display("job table: %0d watchdog expiries, tracked job open for at most %0d cycles",
             watchdog_exits, age_max);
    $display("completions: %0d loads of the tracked slot, at most %0d cycles waited", loaded,
             account_waited_max);
    if (drr_grants == 0 || served == 0 || watchdog_exits == 0 || loaded == 0) begin
      $fatal(1, "a bound was never approached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
