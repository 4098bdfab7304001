module tb_unique_fv;
  import bnc_pkg::*;
  import bnc_control_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   seed;

  always #1 clk = !clk;

  function automatic logic chance(int per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // completion uniqueness
  cycle_t cycle;
  cycle_t watchdog_limit;
  logic admit;
  job_t admit_slot;
  logic [15:0] tag;
  logic [3:0] admit_record;
  logic [NUM_JOBS-1:0] abort_hit;
  logic frame_start;
  logic [3:0] frame_start_record;
  logic [15:0] orphan;
  logic [15:0] frame_end;
  logic retire;
  logic [3:0] retire_record;
  logic [NUM_JOBS-1:0] settled;
  logic [NUM_JOBS-1:0] closed;
  logic immediate;
  logic late;
  logic compl_ready;
  job_t tracked_slot;

  bnc_completion_fv u_completion_fv (
      .i_clk               (clk),
      .i_cycle             (cycle),
      .i_watchdog_limit    (watchdog_limit),
      .i_admit             (admit),
      .i_admit_slot        (admit_slot),
      .i_tag               (tag),
      .i_admit_record      (admit_record),
      .i_abort_hit         (abort_hit),
      .i_frame_start       (frame_start),
      .i_frame_start_record(frame_start_record),
      .i_orphan            (orphan),
      .i_frame_end         (frame_end),
      .i_retire            (retire),
      .i_retire_record     (retire_record),
      .i_settled           (settled),
      .i_closed            (closed),
      .i_immediate         (immediate),
      .i_late              (late),
      .i_compl_ready       (compl_ready),
      .i_tracked           (tracked_slot)
  );

  // pass queue
  logic [NUM_JOBS-1:0] candidate;
  cycle_t [NUM_JOBS-1:0] deadline;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] next;
  cw_t [NUM_JOBS-1:0] cw_base;
  logic param_write;
  job_t param_slot;
  job_param_t param;
  logic mark;
  cw_t mark_cw;
  logic mark_dropped;
  logic queue_push;
  cw_t queue_cw;
  job_t queue_job;
  logic [3:0] queue_pass;
  logic [NUM_JOBS-1:0] release_due;
  logic decode_ready;
  logic result_take;
  logic result_engine;
  logic track;

  bnc_pass_queue_fv u_pass_queue_fv (
      .i_clk          (clk),
      .i_candidate    (candidate),
      .i_deadline     (deadline),
      .i_next         (next),
      .i_cw_base      (cw_base),
      .i_admit        (param_write),
      .i_admit_slot   (param_slot),
      .i_admit_param  (param),
      .i_mark         (mark),
      .i_mark_cw      (mark_cw),
      .i_mark_dropped (mark_dropped),
      .i_queue_push   (queue_push),
      .i_queue_cw     (queue_cw),
      .i_queue_job    (queue_job),
      .i_queue_pass   (queue_pass),
      .i_release_due  (release_due),
      .i_decode_ready (decode_ready),
      .i_result_take  (result_take),
      .i_result_engine(result_engine),
      .i_track        (track)
  );

  // Records and slots are drawn from a few values, so that the tracked slot
  // is admitted, started, finished, completed and released many times.
  task automatic drive();
    cycle = cycle + 1'b1;
    if (chance(2)) watchdog_limit = chance(500) ? '0 : cycle_t'(16 + $urandom % 200);
    admit = chance(150);
    admit_slot = chance(400) ? tracked_slot : job_t'($urandom % 8);
    tag = 16'($urandom);
    admit_record = 4'($urandom % 4);
    abort_hit = '0;
    if (chance(5)) abort_hit[$urandom%8] = 1'b1;
    if (chance(3)) abort_hit[tracked_slot] = 1'b1;
    frame_start = chance(100);
    frame_start_record = 4'($urandom % 4);
    orphan = '0;
    frame_end = '0;
    if (chance(10)) orphan[$urandom%4] = 1'b1;
    if (chance(10)) frame_end[$urandom%4] = 1'b1;
    retire = chance(150);
    retire_record = 4'($urandom % 4);
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      if (chance(100)) settled[slot] = !settled[slot];
      if (chance(100)) closed[slot] = !closed[slot];
    end
    immediate = chance(50);
    late = chance(500);
    compl_ready = chance(400);

    candidate = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (chance(5)) candidate[job] = 1'b1;
      deadline[job] = cycle_t'($urandom % 8);
      next[job] = NUM_CW_JOB_W'($urandom % 4);
      cw_base[job] = cw_t'($urandom % 4);
      release_due[job] = chance(100);
    end
    param_write = chance(50);
    param_slot = job_t'($urandom);
    param = job_param_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    mark = chance(200);
    mark_cw = cw_t'($urandom % 4);
    mark_dropped = chance(300);
    queue_push = chance(300);
    queue_cw = cw_t'($urandom);
    queue_job = job_t'($urandom);
    queue_pass = 4'($urandom);
    decode_ready = chance(400);
    result_take = chance(300);
    result_engine = 1'($urandom);
    track = chance(200);
  endtask

  // how often each property was met
  int completions;
  int readmissions;
  int tracked_out;
  int queue_full;

  always @(posedge clk) begin
    if (u_completion_fv.rst_n) begin
      if (u_completion_fv.handshake && u_completion_fv.holding_r) completions <= completions + 1;
      if (u_completion_fv.admit_tracked && u_completion_fv.admitted_r) begin
        readmissions <= readmissions + 1;
      end
      if (u_pass_queue_fv.queue_taken && u_pass_queue_fv.tracked_next) begin
        tracked_out <= tracked_out + 1;
      end
      if (u_pass_queue_fv.pending_r == u_pass_queue_fv.PENDING_MAX) queue_full <= queue_full + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    completions = 0;
    readmissions = 0;
    tracked_out = 0;
    queue_full = 0;
    cycle = '0;
    watchdog_limit = '0;
    settled = '0;
    closed = '0;
    candidate = '0;
    tracked_slot = job_t'($urandom % 8);
    drive();
    for (int step = 0; step < CYCLES; step++) begin
      @(negedge clk);
      drive();
    end
    $display("completions: %0d of the tracked slot taken, %0d admissions after the first",
             completions, readmissions);
    $display("pass queue: %0d tracked entries taken, %0d cycles with five entries held",
             tracked_out, queue_full);
    if (completions == 0 || readmissions == 0 || tracked_out == 0 || queue_full == 0) begin
      $fatal(1, "a property was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
